// file list of the bench tb_common_ram: the RAM wrappers mapped to the ASAP7 macro models
+define+JICE_ASAP7
rtl/pkg/jice_pkg.sv
-f rtl/common/common.f
-f rtl/common/asap7/asap7.f
dv/unit/common/tb_common_stream.sv
dv/unit/common/tb_common_ram_check.sv
dv/unit/common/tb_common_ram.sv
