`verilator_config

// Only the ports are public. Every net of the flat netlist made public adds about half again
// to the build's memory, and the tests drive and watch the ports alone.
public_flat_rw -module "gmd_top" -var "clk"
public_flat_rw -module "gmd_top" -var "rst_n"
public_flat_rw -module "gmd_top" -var "psel"
public_flat_rw -module "gmd_top" -var "penable"
public_flat_rw -module "gmd_top" -var "pwrite"
public_flat_rw -module "gmd_top" -var "paddr"
public_flat_rw -module "gmd_top" -var "pwdata"
public_flat_rw -module "gmd_top" -var "pstrb"
public_flat_rw -module "gmd_top" -var "pprot"
public_flat_rw -module "gmd_top" -var "prdata"
public_flat_rw -module "gmd_top" -var "pready"
public_flat_rw -module "gmd_top" -var "pslverr"
public_flat_rw -module "gmd_top" -var "s_axis_chan_tdata"
public_flat_rw -module "gmd_top" -var "s_axis_chan_tvalid"
public_flat_rw -module "gmd_top" -var "s_axis_chan_tready"
public_flat_rw -module "gmd_top" -var "s_axis_chan_tlast"
public_flat_rw -module "gmd_top" -var "s_axis_vec_tdata"
public_flat_rw -module "gmd_top" -var "s_axis_vec_tvalid"
public_flat_rw -module "gmd_top" -var "s_axis_vec_tready"
public_flat_rw -module "gmd_top" -var "s_axis_vec_tlast"
public_flat_rw -module "gmd_top" -var "s_axis_prior_tdata"
public_flat_rw -module "gmd_top" -var "s_axis_prior_tkeep"
public_flat_rw -module "gmd_top" -var "s_axis_prior_tvalid"
public_flat_rw -module "gmd_top" -var "s_axis_prior_tready"
public_flat_rw -module "gmd_top" -var "s_axis_prior_tlast"
public_flat_rw -module "gmd_top" -var "m_axis_llr_tdata"
public_flat_rw -module "gmd_top" -var "m_axis_llr_tkeep"
public_flat_rw -module "gmd_top" -var "m_axis_llr_tuser"
public_flat_rw -module "gmd_top" -var "m_axis_llr_tvalid"
public_flat_rw -module "gmd_top" -var "m_axis_llr_tready"
public_flat_rw -module "gmd_top" -var "m_axis_llr_tlast"
public_flat_rw -module "gmd_top" -var "irq"
