// file list of the bench tb_common (paths relative to the repository root)
-f rtl/common/common.f
dv/unit/common/tb_common_stream.sv
dv/unit/common/tb_common_arb.sv
dv/unit/common/tb_common_credit.sv
dv/unit/common/tb_common_cdc.sv
dv/unit/common/tb_common_misc.sv
dv/unit/common/tb_common.sv
