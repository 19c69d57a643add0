rtl/vlane/jv_vlane_pkg.sv
rtl/vlane/jv_vlane_vrf.sv
rtl/vlane/jv_vlane_alu.sv
rtl/vlane/jv_vlane_fxp.sv
rtl/vlane/jv_vlane_mac.sv
rtl/vlane/jv_vlane_div.sv
rtl/vlane/jv_vlane.sv
rtl/vlane/jv_vxlane_layout_pkg.sv
rtl/vlane/jv_vxlane_pkg.sv
rtl/vlane/jv_vxlane_slide.sv
rtl/vlane/jv_vxlane_reduce.sv
rtl/vlane/jv_vxlane.sv
