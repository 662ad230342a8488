rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1rw.sv
rtl/gct_seq.sv
rtl/gct_table_copy.sv
rtl/gct_const_regs.sv
rtl/gct_ctrl.sv
dv/tb/tb_const_bus.sv
dv/unit/ctrl_apb/ctrl_check_pkg.sv
dv/unit/ctrl_apb/ctrl_apb_master.sv
dv/unit/ctrl_seq/ctrl_model.sv
dv/unit/ctrl_swap/tb_ctrl_swap.sv
