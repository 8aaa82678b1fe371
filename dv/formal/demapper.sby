# Proof of the demapper's payload compaction and packing at LANES = 8
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 12
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DFD_LANES=8 -DFD_FORMAL fd_pkg.sv fd_demapper_pkg.sv fd_demapper_rank.sv fd_compact_levels.sv fd_demapper_pack.sv fd_demapper_pack_formal.sv --top fd_demapper_pack_formal
prep -top fd_demapper_pack_formal
flatten
splitcells
splitnets
opt_clean -purge
opt -fast
wreduce
opt_clean

[files]
../../rtl/fd_pkg.sv
../../rtl/fd_demapper_pkg.sv
../../rtl/fd_demapper_rank.sv
../../rtl/fd_compact_levels.sv
../../rtl/fd_demapper_pack.sv
fd_demapper_pack_formal.sv
