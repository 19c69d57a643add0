-f rtl/common/common.f
-f rtl/router/router.f
-f rtl/smem/smem.f
syn/stubs/jv_tile_empty.sv
rtl/top/jv_node.sv
