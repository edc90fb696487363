// file list of rtl/wdma: write DMA (paths relative to the repository root)
rtl/wdma/jice_wdma_pkg.sv
rtl/wdma/jice_wdma_pack.sv
rtl/wdma/jice_wdma_split.sv
rtl/wdma/jice_wdma_wgen.sv
rtl/wdma/jice_wdma_resp.sv
rtl/wdma/jice_wdma_macw.sv
rtl/wdma/jice_wdma_issue.sv
rtl/wdma/jice_wdma.sv
