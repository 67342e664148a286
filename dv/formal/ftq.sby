[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 3
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/lk_ifu.f -f rtl/macros_sim.f -f dv/formal/formal.f --top lk_ftq
prep -top lk_ftq
flatten
delete -port lk_ftq/o_*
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
