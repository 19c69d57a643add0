rtl/ni/jv_ni_pkg.sv
rtl/ni/jv_ni_slice.sv
rtl/ni/jv_ni_cfg.sv
rtl/ni/jv_ni_req.sv
rtl/ni/jv_ni_rob.sv
rtl/ni/jv_ni_rsp.sv
rtl/ni/jv_ni.sv
