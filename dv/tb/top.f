// File list of the top-level bench (bench "top", top module tb_top; paths relative to the
// repository root): the design with its packages, the reference model, the bench interfaces,
// agent and environment classes, tests, protocol assertions and their bind statements, the
// read DMA checker and its bind statement, and the C harness that runs the shipped driver
// (compiled with sw/jice_drv.c).
-f rtl/jice.f
-f dv/model/model.f
+incdir+dv/agents
+incdir+dv/env
+incdir+dv/tests
dv/tb/jice_tb_ctl_if.sv
dv/tb/jice_tb_axi_if.sv
dv/tb/jice_tb_apb_if.sv
dv/tb/jice_tb_key_if.sv
dv/tb/jice_tb_axis_if.sv
dv/env/jice_tb_pkg.sv
dv/tb/jice_test_pkg.sv
dv/sva/jice_axi_sva.sv
dv/sva/jice_apb_sva.sv
dv/sva/jice_axis_sva.sv
dv/sva/jice_keyport_sva.sv
dv/sva/jice_sva_bind.sv
dv/sva/jice_rdma_sva.sv
dv/sva/jice_rdma_sva_bind.sv
dv/tb/jice_tb_key_scan.sv
dv/tb/jice_tb_key_scan_imp.sv
dv/tb/jice_tb_probe.sv
dv/tb/jice_tb_deposit.sv
dv/tb/tb_top.sv
dv/tb/jice_tb_drv.cpp
