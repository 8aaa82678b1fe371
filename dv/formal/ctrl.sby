# Bounded proof of the control checkers from reset
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DFD_LANES=8 -DFD_FORMAL fd_pkg.sv fd_ctrl_pkg.sv fd_ctrl_acq_pkg.sv fd_ctrl_apb.sv fd_ctrl_cfg.sv fd_ctrl_regs.sv fd_ctrl_commit.sv fd_ctrl_los.sv fd_ctrl_irq.sv fd_event_counter.sv fd_ctrl_acq.sv fd_ctrl.sv fd_apb_checker.sv fd_ctrl_checker.sv fd_ctrl_acq_checker.sv fd_ctrl_acq_commit_checker.sv fd_ctrl_formal.sv --top fd_ctrl_formal
prep -top fd_ctrl_formal

[files]
../../rtl/fd_pkg.sv
../../rtl/fd_ctrl_pkg.sv
../../rtl/fd_ctrl_acq_pkg.sv
../../rtl/fd_ctrl_apb.sv
../../rtl/fd_ctrl_cfg.sv
../../rtl/fd_ctrl_regs.sv
../../rtl/fd_ctrl_commit.sv
../../rtl/fd_ctrl_los.sv
../../rtl/fd_ctrl_irq.sv
../../rtl/fd_event_counter.sv
../../rtl/fd_ctrl_acq.sv
../../rtl/fd_ctrl.sv
../../rtl/checkers/fd_apb_checker.sv
../../rtl/checkers/fd_ctrl_checker.sv
../../rtl/checkers/fd_ctrl_acq_checker.sv
../../rtl/checkers/fd_ctrl_acq_commit_checker.sv
fd_ctrl_formal.sv
