[tasks]
prove
match

[options]
mode prove
prove: depth 3
match: depth 1

[engines]
prove: smtbmc yices
match: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_itlb
prep -top lk_itlb
flatten
prove: cutpoint w:miss_entry_match w:miss_fill_match
prove: chformal -assert -remove lk_itlb/u_itlb_props.a_covered_match
match: chformal -assert -remove lk_itlb/u_itlb_props.a_id_free lk_itlb/u_itlb_props.a_two_out lk_itlb/u_itlb_props.a_page_once lk_itlb/u_itlb_props.a_miss_request lk_itlb/u_itlb_props.a_dup_quiet lk_itlb/u_itlb_props.a_stale_drop lk_itlb/u_itlb_props.a_live_use lk_itlb/u_itlb_props.a_fill_page lk_itlb/u_itlb_props.a_link_slot lk_itlb/u_itlb_props.a_link_req lk_itlb/u_itlb_props.a_req_stable
delete -port lk_itlb/o_*
opt_clean

[files]
rtl rtl
dv/formal dv/formal
