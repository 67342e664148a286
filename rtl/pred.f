rtl/pkg/lk_hist_pkg.sv
rtl/pkg/lk_ftq_pkg.sv
rtl/pkg/lk_l0_pkg.sv
rtl/units/lk_hist_rec.sv
rtl/units/lk_hist_ghist.sv
rtl/units/lk_hist_updq_fifo.sv
rtl/units/lk_hist_updq_pair.sv
rtl/units/lk_hist_updq.sv
rtl/units/lk_hist.sv
rtl/units/lk_ftq_store.sv
rtl/units/lk_ftq_probe.sv
rtl/units/lk_ftq_ptr.sv
rtl/units/lk_ftq_redirect.sv
rtl/units/lk_ftq_retire.sv
rtl/units/lk_ftq.sv
rtl/units/lk_btb_l0.sv
rtl/units/lk_btb_way.sv
rtl/units/lk_btb.sv
rtl/units/lk_bp_dir_resolve.sv
rtl/units/lk_bp_dir_update.sv
rtl/units/lk_bp_dir_table.sv
rtl/units/lk_bp_dir.sv
rtl/units/lk_bp_sel_c2.sv
rtl/units/lk_bp_sel_pick.sv
rtl/units/lk_bp_sel_ras.sv
rtl/units/lk_bp_sel_fp.sv
rtl/units/lk_bp_sel_table.sv
rtl/units/lk_bp_sel.sv
rtl/units/lk_ras_ind_stack.sv
rtl/units/lk_ras_ind_table.sv
rtl/units/lk_ras_ind.sv
