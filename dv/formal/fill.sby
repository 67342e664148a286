[tasks]
own
progress_0 progress
progress_1 progress
progress_2 progress
progress_3 progress
progress_4 progress
progress_5 progress
progress_6 progress
progress_7 progress

[options]
mode prove
own: depth 4
progress: depth 1

[engines]
smtbmc yices

[script]
own: read_slang -D FORMAL -D SYNTHESIS -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
progress_0: read_slang -D FORMAL -D SYNTHESIS -D FILL_PROGRESS_BUF=0 -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
progress_1: read_slang -D FORMAL -D SYNTHESIS -D FILL_PROGRESS_BUF=1 -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
progress_2: read_slang -D FORMAL -D SYNTHESIS -D FILL_PROGRESS_BUF=2 -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
progress_3: read_slang -D FORMAL -D SYNTHESIS -D FILL_PROGRESS_BUF=3 -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
progress_4: read_slang -D FORMAL -D SYNTHESIS -D FILL_PROGRESS_BUF=4 -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
progress_5: read_slang -D FORMAL -D SYNTHESIS -D FILL_PROGRESS_BUF=5 -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
progress_6: read_slang -D FORMAL -D SYNTHESIS -D FILL_PROGRESS_BUF=6 -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
progress_7: read_slang -D FORMAL -D SYNTHESIS -D FILL_PROGRESS_BUF=7 -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_icache_fill
prep -top lk_icache_fill
flatten
delete -port lk_icache_fill/o_*
own: chformal -assert -remove lk_icache_fill/u_fill_props.a_progress lk_icache_fill/u_fill_props.a_wait_cadence lk_icache_fill/u_fill_props.a_wait_passed lk_icache_fill/u_fill_props.a_wait_beats lk_icache_fill/u_fill_props.a_wait_others
progress: chformal -assert -remove lk_icache_fill/u_fill_props.a_one_owner lk_icache_fill/u_fill_props.a_shadow_unique lk_icache_fill/u_fill_props.a_held_line lk_icache_fill/u_fill_props.a_ar_line lk_icache_fill/u_fill_props.a_ar_format lk_icache_fill/u_fill_props.a_ar_stable lk_icache_fill/u_fill_props.a_link_drop lk_icache_fill/u_fill_props.a_fwd_drop lk_icache_fill/u_fill_props.a_done_drop lk_icache_fill/u_fill_props.a_fwd_no_tag_read
progress: chformal -assert2assume lk_icache_fill/u_fill_props.a_held_live lk_icache_fill/u_fill_props.a_alloc_free lk_icache_fill/u_fill_props.a_link_state lk_icache_fill/u_fill_props.a_link_beats lk_icache_fill/u_fill_props.a_link_wait lk_icache_fill/u_fill_props.a_link_ar lk_icache_fill/u_fill_props.a_link_install lk_icache_fill/u_fill_props.a_ar_unique lk_icache_fill/u_fill_props.a_ar_once lk_icache_fill/u_fill_props.a_fwd_after_last
progress: cutpoint lk_icache_fill/match lk_icache_fill/earlier
opt_clean

[files]
rtl rtl
dv/formal dv/formal
