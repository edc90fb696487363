// file list of rtl/tag: tag unit (paths relative to the repository root; needs
// rtl/pkg/jice_pkg.sv and rtl/common/common.f)
rtl/tag/jice_tag.sv
