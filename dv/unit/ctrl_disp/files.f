rtl/gct_pkg.sv
rtl/gct_const_pkg.sv
rtl/gct_ram_1r1w.sv
rtl/gct_ram_1rw.sv
rtl/gct_seq.sv
rtl/gct_table_copy.sv
rtl/gct_const_regs.sv
rtl/gct_ctrl.sv
dv/unit/ctrl_apb/ctrl_apb_master.sv
dv/unit/ctrl_disp/tb_ctrl_disp.sv
