+incdir+dv/tb
dv/bfm/lk_axi_mem_bfm.sv
dv/bfm/lk_l2tlb_bfm.sv
dv/models/lk_pred_model.sv
dv/models/lk_pred_monitor.sv
dv/tb/lk_tb_pkg.sv
dv/tb/lk_be_bfm.sv
dv/tb/lk_ifu_mon.sv
dv/tb/lk_meet_mon.sv
