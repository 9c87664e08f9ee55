rtl/wf_clk_gate.v
rtl/wf_hist.v
rtl/wf_addtree.v
rtl/wf_pe.v
rtl/wf_pe_array.v
dv/checkers/wf_pe_chk.sv
