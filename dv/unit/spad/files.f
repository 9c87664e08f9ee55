rtl/wf_fifo.v
rtl/wf_clk_gate.v
rtl/wf_sram_model.v
rtl/wf_sram_sp.v
rtl/wf_spad_act_bank.v
rtl/wf_spad_wgt_bank.v
rtl/wf_spad.v
dv/checkers/wf_fifo_chk.sv
dv/checkers/wf_spad_chk.sv
