// Package, interfaces and shared modules of rtl/common
rtl/common/ashl_pkg.sv
rtl/common/ashl_axil_if.sv
rtl/common/ashl_bank_if.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_dec_if.sv
rtl/common/ashl_engine_sum_if.sv
rtl/common/ashl_feat_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_model_request_if.sv
rtl/common/ashl_obj_if.sv
rtl/common/ashl_link_if.sv
rtl/common/ashl_rx_event_if.sv
rtl/common/ashl_score_if.sv
rtl/common/ashl_seq_if.sv
rtl/common/ashl_sorted_if.sv
rtl/common/ashl_xform_out_if.sv
rtl/common/ashl_reg_request_if.sv
rtl/common/ashl_release_if.sv
rtl/common/ashl_ram_sp.sv
rtl/common/ashl_ram_2p.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
rtl/common/ashl_model_window.sv
rtl/common/ashl_swap_ctl.sv
rtl/common/ashl_axil_flat.sv
rtl/common/ashl_axil_slave.sv
rtl/common/ashl_reg_counter.sv
rtl/common/ashl_reg_w1c.sv
rtl/common/ashl_reg_irq.sv
rtl/common/ashl_reg_lane_err.sv
rtl/common/ashl_reg_ctrl.sv
rtl/common/ashl_reg_model_port.sv
