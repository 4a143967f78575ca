+incdir+dv/tests
dv/tb/mpsn_tb_pkg.sv
dv/model/mpsn_ref_model.sv
dv/tb/mpsn_tb_env_pkg.sv
dv/tb/mpsn_apb_if.sv
dv/tb/mpsn_jtag_if.sv
dv/tb/mpsn_inst_model.sv
dv/tb/mpsn_link_fault.sv
dv/tb/mpsn_ring_mon.sv
dv/tb/mpsn_tb_top.sv
dv/tb/mpsn_tb_big.sv
