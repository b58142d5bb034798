# The pins of the register file macros are entered on M4 alone, because vias onto them from M5
# left 575 routing violations against the macros' own supply straps.
export POST_PDN_TCL = $(PNR_HOME)/pnr/macro_pin_keepout.tcl
