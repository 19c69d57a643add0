-f rtl/common/common.f
-f rtl/sysport/sysport.f
-f rtl/partctrl/partctrl.f
-f rtl/sync/sync.f
syn/stubs/jv_node_empty.sv
rtl/top/jv_array.sv
