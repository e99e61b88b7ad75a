+incdir+dv/tb
+incdir+dv/model
+incdir+dv/checkers
dv/tb/dsc_tb_pkg.sv
dv/model/dsc_model_pkg.sv
dv/tb/dsc_axis_source.sv
dv/tb/dsc_apb_master.sv
dv/tb/dsc_du_source.sv
dv/tb/dsc_onu_model.sv
dv/tb/dsc_burst_receiver.sv
dv/tb/dsc_framer.sv
dv/tb/dsc_tod_source.sv
dv/tb/dsc_scoreboard.sv
dv/tb/dsc_cover.sv
dv/tb/dsc_list_capture.sv
dv/tb/dsc_hold_watch.sv
dv/tb/tb_dsc_top.sv
