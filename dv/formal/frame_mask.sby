# Proof that header and pilot lanes never overlap, at LANES = 8
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 10
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DFD_LANES=8 -DFD_FORMAL fd_pkg.sv fd_frame_mask.sv fd_frame_mask_formal.sv --top fd_frame_mask_formal
prep -top fd_frame_mask_formal

[files]
../../rtl/fd_pkg.sv
../../rtl/fd_frame_mask.sv
fd_frame_mask_formal.sv
