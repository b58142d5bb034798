# The packer has no registers and 3,018 ports around about 1,400 cells, and pin placement at the
# default utilization asked for a die perimeter of 290 um, so the core is spread to 2.5 %.
export CORE_UTILIZATION = 2.5
