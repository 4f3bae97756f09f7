+incdir+rtl/include
+incdir+dv/tests
dv/tb/top/pgt_tb_pkg.sv
dv/model/pgt_model_pkg.sv
dv/model/pgt_gate_model_pkg.sv
dv/tb/top/pgt_apb_bfm.sv
dv/tb/top/pgt_tsu_bfm.sv
dv/tb/top/pgt_rx_bfm.sv
dv/tb/top/pgt_tx_merge_bfm.sv
dv/tb/top/pgt_offer_mon.sv
dv/tb/top/pgt_tb_top.sv
dv/tb/top/pgt_tb_dpi.cpp
