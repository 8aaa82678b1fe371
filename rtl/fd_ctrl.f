rtl/fd_ctrl_pkg.sv
rtl/fd_ctrl_acq_pkg.sv
rtl/fd_ctrl_apb.sv
rtl/fd_ctrl_cfg.sv
rtl/fd_ctrl_regs.sv
rtl/fd_ctrl_commit.sv
rtl/fd_ctrl_los.sv
rtl/fd_ctrl_irq.sv
rtl/fd_ctrl_acq.sv
rtl/fd_ctrl.sv
