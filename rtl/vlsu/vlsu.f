rtl/vlsu/jv_tcm.sv
rtl/vlsu/jv_vlsu_pkg.sv
rtl/vlsu/jv_vlsu_queue.sv
rtl/vlsu/jv_vlsu_addr.sv
rtl/vlsu/jv_vlsu_seg_pack.sv
rtl/vlsu/jv_vlsu_seg_unpack.sv
rtl/vlsu/jv_vlsu_issue.sv
rtl/vlsu/jv_vlsu_ret.sv
rtl/vlsu/jv_vlsu.sv
