// Self-test bench of the reference model, top tb_model.
rtl/pkg/jice_pkg.sv
-f dv/model/model.f
+incdir+dv/model/test
dv/model/test/tb_model.sv
