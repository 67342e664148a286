[tasks]
own
progress

[options]
own: mode prove
own: depth 4
progress: mode bmc
progress: depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
prep -top lk_icache_fill
flatten
delete -port lk_icache_fill/o_*
own: chformal -assert -remove lk_icache_fill/u_fill_props.a_progress
progress: chformal -assert -remove lk_icache_fill/u_fill_props.a_one_owner lk_icache_fill/u_fill_props.a_shadow_unique lk_icache_fill/u_fill_props.a_held_line lk_icache_fill/u_fill_props.a_ar_line lk_icache_fill/u_fill_props.a_ar_format
progress: cutpoint lk_icache_fill/match lk_icache_fill/earlier
opt_clean

[files]
rtl rtl
dv/formal dv/formal
