rtl/wf_fifo.v
rtl/wf_reset_sync.v
rtl/wf_regs.v
rtl/wf_cmd_queue.v
rtl/wf_cmd_check.v
rtl/wf_cmd_fetch.v
rtl/wf_cmd_seq.v
rtl/wf_cmd_stat.v
rtl/wf_cmd_tok.v
rtl/wf_cmd_rows.v
rtl/wf_cmd.v
dv/checkers/wf_apb_chk.sv
dv/checkers/wf_cmd_chk.sv
dv/checkers/wf_cmd_tok_chk.sv
dv/checkers/wf_cmd_queue_chk.sv
dv/checkers/wf_cmd_window_chk.sv
dv/checkers/wf_cmd_hold_chk.sv
