# Bounded proof of the repacker's sample accounting at LANES = 8
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 14
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DFD_LANES=8 -DFD_FORMAL fd_pkg.sv fd_tr_repacker_plane.sv fd_tr_repacker.sv fd_repacker_count_formal.sv --top fd_repacker_count_formal
prep -top fd_repacker_count_formal
flatten
splitcells
splitnets
opt_clean -purge
opt -fast
wreduce
opt_clean

[files]
../../rtl/fd_pkg.sv
../../rtl/fd_tr_repacker_plane.sv
../../rtl/fd_tr_repacker.sv
fd_repacker_count_formal.sv
