# With the prior terms the lane has 7,467 ports, and pin placement needs a die edge of about
# 717 um, so the core is spread to 14 %.
export CORE_UTILIZATION = 14
