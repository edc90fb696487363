rtl/ctx/jice_ctx_store.sv
rtl/ctx/jice_ctx_keyport.sv
rtl/ctx/jice_ctx_hpow.sv
rtl/ctx/jice_ctx.sv
