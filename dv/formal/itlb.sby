[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_itlb
prep -top lk_itlb
flatten
cutpoint w:miss_entry_match w:miss_fill_match
delete -port lk_itlb/o_*
opt_clean

[files]
rtl rtl
dv/formal dv/formal
