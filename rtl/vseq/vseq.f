rtl/vseq/jv_vseq_pkg.sv
rtl/vseq/jv_vseq_decode.sv
rtl/vseq/jv_vseq_queue.sv
rtl/vseq/jv_vseq_opq.sv
rtl/vseq/jv_vseq_sb.sv
rtl/vseq/jv_vseq_arith.sv
rtl/vseq/jv_vseq_mem.sv
rtl/vseq/jv_vseq.sv
