// Reference model jice_model_pkg. Needs rtl/pkg/jice_pkg.sv listed before it (the design's
// file list rtl/jice.f does; a bench without the design lists it itself).
+incdir+dv/model
dv/model/jice_model_pkg.sv
