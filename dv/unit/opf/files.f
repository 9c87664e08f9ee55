rtl/wf_fifo.v
rtl/wf_opf_walk.v
rtl/wf_opf_act.v
rtl/wf_opf_wgt.v
rtl/wf_opf_out.v
rtl/wf_opf.v
dv/checkers/wf_opf_chk.sv
