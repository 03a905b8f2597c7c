bind onx_top onx_cover_top #(
    .NUM_PORTS(NUM_PORTS)
) u_cover (
    .clk_i(aclk_i),
    .rst_ni(host_rst_n),
    .status_i(port_status),
    .event_i(port_event),
    .wr_data_valid_i(wr_data_valid),
    .wr_data_ready_i(wr_data_ready),
    .ob_p_data_valid_i(ob_p_data_valid),
    .ob_p_data_ready_i(ob_p_data_ready)
);

bind onx_port onx_cover_port u_cover (
    .clk_i(link_clk_i),
    .rst_ni(link_rst_ni),
    .rx_nak_i(u_link.rx_acknak_valid && u_link.rx_acknak_nak),
    .l1_request_i(u_pm.u_link.state_q inside {onx_pm_pkg::PM_WAIT, onx_pm_pkg::PM_REQUEST_ACK})
);

// a tlp held at its first beat only because the replay buffer has no room
bind onx_dll_tx onx_cover_dll_tx u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .replay_full_i(skid_valid && !tl_mid_q && !draining_q && dl_state_i == DL_ACTIVE && !replay_busy &&
                   !room_ok),
    .nullified_i(phy_tx_valid_o && phy_tx_ready_i && phy_tx_eop_o && phy_tx_nullify_o)
);

bind onx_axi_slv onx_cover_axi_slv #(
    .NUM_PORTS(NUM_PORTS)
) u_cover (
    .clk_i(aclk_i),
    .rst_ni(aresetn_i),
    .contain_i(refuse_i),
    .owed_r_i(owed_r_q != '0),
    .owed_w_i(owed_w_q != '0)
);

bind onx_tag_table onx_cover_tag_table u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .change_waits_i(width_pending_o && !all_free),
    .leave_ten_i(width_switch && width_q == TAG_WIDTH_10)
);
