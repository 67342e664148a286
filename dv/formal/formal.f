dv/formal/lk_icache_fill_props.sv
dv/formal/lk_itlb_props.sv
dv/formal/lk_ftq_props.sv
dv/formal/lk_icache_fill_bind.sv
dv/formal/lk_itlb_bind.sv
dv/formal/lk_ftq_bind.sv
