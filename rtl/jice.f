// file list of the whole design (paths relative to the repository root): shared packages,
// common cells, then one list per unit
+incdir+rtl/common
rtl/pkg/jice_pkg.sv
rtl/pkg/jice_reg_pkg.sv
-f rtl/common/common.f
-f rtl/aes/aes.f
-f rtl/ghash/ghash.f
-f rtl/tag/tag.f
-f rtl/sched/sched.f
-f rtl/rdma/rdma.f
-f rtl/wdma/wdma.f
-f rtl/fmt/fmt.f
-f rtl/ctx/ctx.f
-f rtl/regs/regs.f
-f rtl/stream/stream.f
-f rtl/top/top.f
