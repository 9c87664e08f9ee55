rtl/wf_addtree.v
rtl/wf_clk_gate.v
rtl/wf_cmd.v
rtl/wf_cmd_check.v
rtl/wf_cmd_fetch.v
rtl/wf_cmd_queue.v
rtl/wf_cmd_seq.v
rtl/wf_cmd_stat.v
rtl/wf_cmd_tok.v
rtl/wf_cmd_rows.v
rtl/wf_dma.v
rtl/wf_dma_rd.v
rtl/wf_dma_stop.v
rtl/wf_dma_rd_route.v
rtl/wf_dma_wr.v
rtl/wf_dma_wr_seq.v
rtl/wf_fifo.v
rtl/wf_hist.v
rtl/wf_opf.v
rtl/wf_opf_act.v
rtl/wf_opf_out.v
rtl/wf_opf_walk.v
rtl/wf_opf_wgt.v
rtl/wf_pe.v
rtl/wf_pe_array.v
rtl/wf_post.v
rtl/wf_post_addr.v
rtl/wf_post_out.v
rtl/wf_post_pipe.v
rtl/wf_post_pool.v
rtl/wf_post_rq.v
rtl/wf_post_seq.v
rtl/wf_pwr.v
rtl/wf_regs.v
rtl/wf_reset_sync.v
rtl/wf_spad.v
rtl/wf_spad_act_bank.v
rtl/wf_spad_wgt_bank.v
rtl/wf_sram_sp.v
rtl/wf_sram_dp.v
rtl/wf_sram_fifo.v
rtl/wf_tenc.v
rtl/wf_tenc_lane.v
rtl/wf_tenc_naf.v
rtl/wf_tenc_ser.v
rtl/wf_npu_top.v
