// file list of the bench tb_ghash (paths relative to the repository root): the shared
// package, the common cells and the GHASH unit, the reference model, then the bench
+incdir+rtl/common
rtl/pkg/jice_pkg.sv
-f rtl/common/common.f
-f rtl/ghash/ghash.f
-f dv/model/model.f
+incdir+dv/unit/ghash
+incdir+dv/unit/bench
dv/unit/bench/jice_unit_watchdog.sv
dv/unit/ghash/tb_ghash_if.sv
dv/unit/ghash/tb_ghash_pkg.sv
dv/unit/ghash/tb_ghash.sv
