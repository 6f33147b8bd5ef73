+incdir+rtl/pkg
rtl/pkg/ev_pkg.sv
rtl/common/ev_ram_1p.sv
rtl/spad/ev_bank_array.sv
rtl/seq/ev_seq_decode.sv
rtl/seq/ev_seq_job.sv
rtl/seq/ev_seq_load.sv
rtl/seq/ev_seq_tile.sv
rtl/seq/ev_seq_chunks.sv
rtl/seq/ev_seq_dec_tile.sv
rtl/seq/ev_seq_dec.sv
rtl/seq/ev_seq_verify.sv
rtl/seq/ev_seq_delta.sv
rtl/seq/ev_seq_engine.sv
rtl/seq/ev_seq_pass.sv
rtl/seq/ev_seq_route.sv
rtl/seq/ev_seq_coef.sv
rtl/seq/ev_seq_status.sv
rtl/seq/ev_seq_pbuf.sv
rtl/seq/ev_seq.sv
