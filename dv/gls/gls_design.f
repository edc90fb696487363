// File list of the design side of the netlist checks (make gls; paths relative to the
// repository root): the shared packages (the benches import them) and the netlist shell
// dv/gls/jice_top.sv. dv/gls/gls.sh adds the simulation models of the ASAP7 RAM macros
// (rtl/common/asap7/jice_asap7_*_model.sv and fake*.sv), the renamed netlist and the
// platform's cell models (the last two are not part of the repository). The project's model
// of the clock-gate cell is not read: the platform's cell models define that cell.
+incdir+rtl/common
rtl/pkg/jice_pkg.sv
rtl/pkg/jice_reg_pkg.sv
dv/gls/jice_top.sv
