rtl/vlsu/jv_tcm.sv
