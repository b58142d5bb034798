# The delay line is stored in fakeregfile_128x64 macros, and vias dropped onto their pins from M5
# left 1,908 routing violations against the macros' M4 supply straps, so the pins are entered on
# M4 alone as in the LLR assembler.
export POST_PDN_TCL = $(PNR_HOME)/pnr/macro_pin_keepout.tcl
