rtl/wf_clk_gate.v
rtl/wf_fifo.v
rtl/wf_post_pipe.v
rtl/wf_post_rq.v
rtl/wf_post_seq.v
rtl/wf_post_addr.v
rtl/wf_post_pool.v
rtl/wf_post_out.v
rtl/wf_post.v
dv/checkers/wf_post_chk.sv
