--timescale 1ns/1ps
--no-sched-zero-delay
-Idv/tb
dv/checkers/wf_top_chk.sv
dv/checkers/wf_store_rows_chk.sv
dv/checkers/wf_cmd_stat_mon.sv
dv/tb/wf_tb_axi_mem.sv
dv/tb/wf_tb_apb_host.sv
dv/tb/wf_tb_radar.sv
dv/tb/wf_tb_wr_mon.sv
dv/tb/wf_tb_job_chk.sv
dv/tb/wf_tb_err_mon.sv
dv/tb/wf_tb_script.sv
dv/tb/tb_top.sv
