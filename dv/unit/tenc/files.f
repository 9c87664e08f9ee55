rtl/wf_tenc_naf.v
rtl/wf_tenc_ser.v
rtl/wf_tenc.v
rtl/wf_tenc_lane.v
dv/checkers/wf_tenc_chk.sv
dv/checkers/wf_tenc_ser_chk.sv
