// Shared definitions
rtl/gmd_pkg.sv
rtl/if/gmd_pre_ctrl_if.sv
rtl/if/gmd_row_if.sv
rtl/if/gmd_gram_if.sv
rtl/if/gmd_ldl_if.sv
rtl/if/gmd_state_wr_if.sv
rtl/if/gmd_bank_if.sv
rtl/if/gmd_det_ctrl_if.sv
rtl/if/gmd_state_rd_if.sv
rtl/if/gmd_det_if.sv
rtl/if/gmd_est_if.sv
rtl/if/gmd_llr_if.sv
rtl/if/gmd_credit_if.sv
rtl/if/gmd_cmpl_if.sv
// Library
rtl/lib/gmd_ram_1p.sv
rtl/lib/gmd_ram_1r1w.sv
rtl/lib/gmd_fifo.sv
// Top
rtl/gmd_top.sv
