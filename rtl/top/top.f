rtl/top/jv_vec.sv
rtl/top/jv_tile.sv
rtl/top/jv_node.sv
rtl/top/jv_array.sv
