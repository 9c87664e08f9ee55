rtl/wf_fifo.v
rtl/wf_sram_sp.v
rtl/wf_sram_dp.v
rtl/wf_sram_model.v
rtl/wf_sram_dp_model.v
rtl/wf_sram_fifo.v
rtl/rdr/wf_rdr_cfar_win.v
rtl/rdr/wf_rdr_cfar.v
dv/rdr/checkers/wf_rdr_cfar_chk.sv
