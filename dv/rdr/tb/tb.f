--timescale 1ns/1ps
--no-sched-zero-delay
dv/tb/wf_tb_apb_host.sv
dv/checkers/wf_apb_chk.sv
dv/rdr/checkers/wf_rdr_axi_chk.sv
dv/rdr/tb/wf_rdr_tb_axi_mem.sv
dv/rdr/tb/wf_rdr_tb_frontend.sv
dv/rdr/tb/wf_rdr_tb_port_chk.sv
dv/rdr/tb/wf_rdr_tb_script.sv
dv/rdr/tb/tb_rdr_top.sv
