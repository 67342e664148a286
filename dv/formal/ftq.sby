[tasks]
prove
cover
cover_full deep
cover_wrap deep

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14
deep: mode cover
deep: skip 40
deep: depth 41

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
deep: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -f rtl/lk_ifu.f -f rtl/macros_sim.f -f dv/formal/formal.f --top lk_ftq
cover: read_slang -D FORMAL -D SYNTHESIS -f rtl/lk_ifu.f -f rtl/macros_sim.f -f dv/formal/formal.f --top lk_ftq
cover_full: read_slang -D FORMAL -D SYNTHESIS -D FTQ_STEER -D FTQ_STEER_FULL -f rtl/lk_ifu.f -f rtl/macros_sim.f -f dv/formal/formal.f --top lk_ftq
cover_wrap: read_slang -D FORMAL -D SYNTHESIS -D FTQ_STEER -f rtl/lk_ifu.f -f rtl/macros_sim.f -f dv/formal/formal.f --top lk_ftq
prep -top lk_ftq
flatten
delete -port lk_ftq/o_*
prove: chformal -cover -remove
cover: chformal -cover -remove lk_ftq/u_ftq_props.c_full lk_ftq/u_ftq_props.c_full_across lk_ftq/u_ftq_props.c_write_wrap lk_ftq/u_ftq_props.c_fetch_wrap lk_ftq/u_ftq_props.c_oldest_wrap lk_ftq/u_ftq_props.c_retire_wrap lk_ftq/u_ftq_props.c_head_wrap
deep: chformal -cover -remove lk_ftq/u_ftq_props.c_pair_leaves lk_ftq/u_ftq_props.c_redirect_pos1 lk_ftq/u_ftq_props.c_redirect_pos0 lk_ftq/u_ftq_props.c_redirect_keep lk_ftq/u_ftq_props.c_bad_restart
cover_full: chformal -cover -remove lk_ftq/u_ftq_props.c_write_wrap lk_ftq/u_ftq_props.c_fetch_wrap lk_ftq/u_ftq_props.c_oldest_wrap lk_ftq/u_ftq_props.c_retire_wrap lk_ftq/u_ftq_props.c_head_wrap
cover_wrap: chformal -cover -remove lk_ftq/u_ftq_props.c_full lk_ftq/u_ftq_props.c_full_across
deep: chformal -assert -remove
splitcells
splitnets -driver
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean
memory_map
opt -fast

[files]
rtl rtl
dv/formal dv/formal
