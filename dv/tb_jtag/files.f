+incdir+dv/tb_jtag
+incdir+dv/common
dv/tb_jtag/tb_jtag_if.sv
dv/tb_jtag/tb_jtag_pkg.sv
dv/tb_jtag/tb_jtag_bsr.sv
dv/tb_jtag/tb_jtag_func.sv
dv/tb_jtag/tb_jtag_fdm.sv
dv/tb_jtag/tb_jtag_instr.sv
dv/common/tb_fault_check.sv
dv/tb_jtag/tb_jtag.sv
