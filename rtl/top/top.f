rtl/top/jv_err_endpoint.sv
rtl/top/jv_tile.sv
rtl/top/jv_node.sv
rtl/top/jv_array.sv
