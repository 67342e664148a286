[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/lk_ifu.f -f dv/formal/formal.f --top lk_ftq
prep -top lk_ftq
flatten
delete -port lk_ftq/o_*
memory_map lk_ftq/written_r
splitcells
splitnets -driver
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl rtl
dv/formal dv/formal
