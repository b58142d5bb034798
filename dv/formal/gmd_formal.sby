[tasks]
seq_kind seq kind yices
seq_cover seq cover
assembler_kind assembler kind yices
assembler_cover assembler cover
banks_kind banks kind
banks_cover banks cover
chains_cover banks cover

[options]
kind: mode prove
cover: mode cover
seq: depth 12
assembler: depth 16
banks: depth 66
banks_kind: depth 12
chains_cover: depth 45

[engines]
yices: smtbmc yices
banks_kind: smtbmc bitwuzla
cover: smtbmc yices

[script]
seq: read_slang --top gmd_formal_seq gmd_pkg.sv gmd_job_pkg.sv gmd_drsd_pkg.sv gmd_pre_ctrl_if.sv gmd_row_if.sv gmd_state_wr_if.sv gmd_bank_if.sv gmd_det_ctrl_if.sv gmd_state_rd_if.sv gmd_det_if.sv gmd_llr_if.sv gmd_credit_if.sv gmd_cmpl_if.sv gmd_ram_pkg.sv gmd_ram_1p_macro.sv gmd_ram_1r1w_macro.sv gmd_ram_1p.sv gmd_ram_1r1w.sv gmd_fifo.sv gmd_apb_regs.sv gmd_chan_ingest.sv gmd_chan_whiten.sv gmd_rsqrt.sv gmd_rsqrt_seed.sv gmd_job_banks.sv gmd_job_chains.sv gmd_job_ctrl.sv gmd_job_desc_queue.sv gmd_job_order.sv gmd_state_mem.sv gmd_det_prior.sv gmd_det_seq.sv gmd_llr_assembler.sv gmd_formal_pkg.sv gmd_formal_pre.sv gmd_formal_seq.sv gmd_formal_assembler.sv gmd_formal_banks.sv
assembler: read_slang --top gmd_formal_assembler gmd_pkg.sv gmd_job_pkg.sv gmd_drsd_pkg.sv gmd_pre_ctrl_if.sv gmd_row_if.sv gmd_state_wr_if.sv gmd_bank_if.sv gmd_det_ctrl_if.sv gmd_state_rd_if.sv gmd_det_if.sv gmd_llr_if.sv gmd_credit_if.sv gmd_cmpl_if.sv gmd_ram_pkg.sv gmd_ram_1p_macro.sv gmd_ram_1r1w_macro.sv gmd_ram_1p.sv gmd_ram_1r1w.sv gmd_fifo.sv gmd_apb_regs.sv gmd_chan_ingest.sv gmd_chan_whiten.sv gmd_rsqrt.sv gmd_rsqrt_seed.sv gmd_job_banks.sv gmd_job_chains.sv gmd_job_ctrl.sv gmd_job_desc_queue.sv gmd_job_order.sv gmd_state_mem.sv gmd_det_prior.sv gmd_det_seq.sv gmd_llr_assembler.sv gmd_formal_pkg.sv gmd_formal_pre.sv gmd_formal_seq.sv gmd_formal_assembler.sv gmd_formal_banks.sv
banks_kind: read_slang --no-implicit-memories --top gmd_formal_banks gmd_pkg.sv gmd_job_pkg.sv gmd_drsd_pkg.sv gmd_pre_ctrl_if.sv gmd_row_if.sv gmd_state_wr_if.sv gmd_bank_if.sv gmd_det_ctrl_if.sv gmd_state_rd_if.sv gmd_det_if.sv gmd_llr_if.sv gmd_credit_if.sv gmd_cmpl_if.sv gmd_ram_pkg.sv gmd_ram_1p_macro.sv gmd_ram_1r1w_macro.sv gmd_ram_1p.sv gmd_ram_1r1w.sv gmd_fifo.sv gmd_apb_regs.sv gmd_chan_ingest.sv gmd_chan_whiten.sv gmd_rsqrt.sv gmd_rsqrt_seed.sv gmd_job_banks.sv gmd_job_chains.sv gmd_job_ctrl.sv gmd_job_desc_queue.sv gmd_job_order.sv gmd_state_mem.sv gmd_det_prior.sv gmd_det_seq.sv gmd_llr_assembler.sv gmd_formal_pkg.sv gmd_formal_pre.sv gmd_formal_seq.sv gmd_formal_assembler.sv gmd_formal_banks.sv
banks_cover: read_slang -D BANK_COVERS --no-implicit-memories --top gmd_formal_banks gmd_pkg.sv gmd_job_pkg.sv gmd_drsd_pkg.sv gmd_pre_ctrl_if.sv gmd_row_if.sv gmd_state_wr_if.sv gmd_bank_if.sv gmd_det_ctrl_if.sv gmd_state_rd_if.sv gmd_det_if.sv gmd_llr_if.sv gmd_credit_if.sv gmd_cmpl_if.sv gmd_ram_pkg.sv gmd_ram_1p_macro.sv gmd_ram_1r1w_macro.sv gmd_ram_1p.sv gmd_ram_1r1w.sv gmd_fifo.sv gmd_apb_regs.sv gmd_chan_ingest.sv gmd_chan_whiten.sv gmd_rsqrt.sv gmd_rsqrt_seed.sv gmd_job_banks.sv gmd_job_chains.sv gmd_job_ctrl.sv gmd_job_desc_queue.sv gmd_job_order.sv gmd_state_mem.sv gmd_det_prior.sv gmd_det_seq.sv gmd_llr_assembler.sv gmd_formal_pkg.sv gmd_formal_pre.sv gmd_formal_seq.sv gmd_formal_assembler.sv gmd_formal_banks.sv
chains_cover: read_slang -D COVER_STIMULUS -D CHAIN_COVERS --no-implicit-memories --top gmd_formal_banks gmd_pkg.sv gmd_job_pkg.sv gmd_drsd_pkg.sv gmd_pre_ctrl_if.sv gmd_row_if.sv gmd_state_wr_if.sv gmd_bank_if.sv gmd_det_ctrl_if.sv gmd_state_rd_if.sv gmd_det_if.sv gmd_llr_if.sv gmd_credit_if.sv gmd_cmpl_if.sv gmd_ram_pkg.sv gmd_ram_1p_macro.sv gmd_ram_1r1w_macro.sv gmd_ram_1p.sv gmd_ram_1r1w.sv gmd_fifo.sv gmd_apb_regs.sv gmd_chan_ingest.sv gmd_chan_whiten.sv gmd_rsqrt.sv gmd_rsqrt_seed.sv gmd_job_banks.sv gmd_job_chains.sv gmd_job_ctrl.sv gmd_job_desc_queue.sv gmd_job_order.sv gmd_state_mem.sv gmd_det_prior.sv gmd_det_seq.sv gmd_llr_assembler.sv gmd_formal_pkg.sv gmd_formal_pre.sv gmd_formal_seq.sv gmd_formal_assembler.sv gmd_formal_banks.sv
seq: prep -top gmd_formal_seq
assembler: prep -top gmd_formal_assembler
banks: prep -top gmd_formal_banks
flatten
cover: chformal -assert -remove
memory_map
opt -full
techmap
opt -fast
opt_clean -purge

[files]
../../rtl/gmd_pkg.sv
../../rtl/units/gmd_job_pkg.sv
../../rtl/units/drsd/gmd_drsd_pkg.sv
../../rtl/if/gmd_pre_ctrl_if.sv
../../rtl/if/gmd_row_if.sv
../../rtl/if/gmd_state_wr_if.sv
../../rtl/if/gmd_bank_if.sv
../../rtl/if/gmd_det_ctrl_if.sv
../../rtl/if/gmd_state_rd_if.sv
../../rtl/if/gmd_det_if.sv
../../rtl/if/gmd_llr_if.sv
../../rtl/if/gmd_credit_if.sv
../../rtl/if/gmd_cmpl_if.sv
../../rtl/lib/gmd_ram_pkg.sv
../../rtl/lib/gmd_ram_1p_macro.sv
../../rtl/lib/gmd_ram_1r1w_macro.sv
../../rtl/lib/gmd_ram_1p.sv
../../rtl/lib/gmd_ram_1r1w.sv
../../rtl/lib/gmd_fifo.sv
../../rtl/units/gmd_apb_regs.sv
../../rtl/units/gmd_chan_ingest.sv
../../rtl/units/gmd_chan_whiten.sv
../../rtl/units/gmd_rsqrt.sv
../../rtl/units/gmd_rsqrt_seed.sv
../../rtl/units/gmd_job_banks.sv
../../rtl/units/gmd_job_chains.sv
../../rtl/units/gmd_job_ctrl.sv
../../rtl/units/gmd_job_desc_queue.sv
../../rtl/units/gmd_job_order.sv
../../rtl/units/gmd_state_mem.sv
../../rtl/units/gmd_det_prior.sv
../../rtl/units/gmd_det_seq.sv
../../rtl/units/gmd_llr_assembler.sv
gmd_formal_pkg.sv
gmd_formal_pre.sv
gmd_formal_seq.sv
gmd_formal_assembler.sv
gmd_formal_banks.sv
