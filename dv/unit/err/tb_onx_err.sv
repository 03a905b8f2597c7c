// onx_err with flat ports for cocotb
module tb_onx_err
  import onx_pkg::*;
(
    input  logic         aclk,
    input  logic         aresetn,
    input  logic         link_clk,
    input  logic         link_rst_n,
    input  logic         link_rst_seen_host_n,
    input  logic         aon_rst_seen_host_n,
    input  logic         host_rst_seen_link_n,
    // host
    input  logic         sw_trigger,
    input  logic [  7:0] contain_clear,
    input  logic         nonfatal_enable,
    input  logic         fatal_msg_enable,
    input  logic [ 31:0] err_fatal,
    input  logic [ 31:0] link_err_fatal,
    input  logic         tag_err_valid,
    input  logic [  4:0] tag_err_code,
    input  logic [127:0] tag_err_hdr,
    input  logic         note_err_valid,
    input  logic [  4:0] note_err_code,
    input  logic [127:0] note_err_hdr,
    input  logic         pm_pme,
    input  logic [ 15:0] pme_requester_id,
    input  logic         pme_to_ack,
    input  logic         link_pm_event,
    output logic [  7:0] contain_status,
    output logic         contained,
    output logic         contain_busy,
    output logic         ev_err_valid,
    output logic [  4:0] ev_err_code,
    output logic [127:0] ev_err_hdr,
    output logic         ev_bad_tlp,
    output logic         ev_bad_dllp,
    output logic         ev_replay_timeout,
    output logic         ev_replay_rollover,
    output logic         ev_msg_err_cor,
    output logic         ev_msg_err_nonfatal,
    output logic         ev_msg_err_fatal,
    output logic [ 15:0] ev_msg_requester_id,
    output logic         ev_ltr_valid,
    output logic [ 31:0] ev_ltr_value,
    output logic         ev_err_hdr_lost,
    output logic         ev_pm_pme,
    output logic         ev_pme_to_ack,
    output logic         ev_retrain_done,
    output logic         ev_link_pm_event,
    // link
    output logic         contain_link,
    input  logic         filter_err_valid,
    input  logic [  4:0] filter_err_code,
    input  logic [127:0] filter_err_hdr,
    input  logic         fc_err_valid,
    input  logic [  4:0] fc_err_code,
    input  logic [127:0] fc_err_hdr,
    input  logic         dll_protocol,
    input  logic         dl_active,
    input  logic         link_enabled,
    input  logic         phy_link_up,
    input  logic         stall,
    input  logic         bad_tlp,
    input  logic         bad_dllp,
    input  logic         replay_timeout,
    input  logic         replay_rollover,
    input  logic         msg_valid,
    input  logic [127:0] msg_hdr,
    input  logic         retrain_ack,
    input  logic         turn_off_sent
);

  // clocks stay low until the testbench sets clocks_on, so that no edge is seen on random initial
  // values before reset is driven
  bit clocks_on = 1'b0;
  wire aclk_gated = aclk & clocks_on;
  wire link_clk_gated = link_clk & clocks_on;

  port_event_t event_out;
  err_record_t tag_err;
  err_record_t filter_err;
  err_record_t fc_err;
  err_record_t note_err;

  assign tag_err = '{code: err_code_e'(tag_err_code), hdr: tag_err_hdr};
  assign filter_err = '{code: err_code_e'(filter_err_code), hdr: filter_err_hdr};
  assign fc_err = '{code: err_code_e'(fc_err_code), hdr: fc_err_hdr};
  assign note_err = '{code: err_code_e'(note_err_code), hdr: note_err_hdr};

  onx_err u_dut (
      .aclk_i               (aclk_gated),
      .aresetn_i            (aresetn),
      .link_rst_seen_host_ni(link_rst_seen_host_n),
      .aon_rst_seen_host_ni (aon_rst_seen_host_n),
      .test_mode_i          (1'b0),
      .sw_trigger_i         (sw_trigger),
      .clear_i              (contain_clear),
      .nonfatal_enable_i    (nonfatal_enable),
      .fatal_msg_enable_i   (fatal_msg_enable),
      .err_fatal_i          (err_fatal),
      .tag_err_valid_i      (tag_err_valid),
      .tag_err_i            (tag_err),
      .note_err_valid_i     (note_err_valid),
      .note_err_i           (note_err),
      .pm_pme_i             (pm_pme),
      .pme_requester_id_i   (pme_requester_id),
      .pme_to_ack_i         (pme_to_ack),
      .link_pm_event_i      (link_pm_event),
      .contain_status_o     (contain_status),
      .contained_o          (contained),
      .contain_busy_o       (contain_busy),
      .event_o              (event_out),
      .link_clk_i           (link_clk_gated),
      .link_gclk_i          (link_clk_gated),
      .link_rst_ni          (link_rst_n),
      .host_rst_seen_link_ni(host_rst_seen_link_n),
      .contain_link_o       (contain_link),
      .link_err_fatal_i     (link_err_fatal),
      .filter_err_valid_i   (filter_err_valid),
      .filter_err_i         (filter_err),
      .fc_err_valid_i       (fc_err_valid),
      .fc_err_i             (fc_err),
      .dll_protocol_i       (dll_protocol),
      .dl_active_i          (dl_active),
      .link_enabled_i       (link_enabled),
      .phy_link_up_i        (phy_link_up),
      .stall_i              (stall),
      .bad_tlp_i            (bad_tlp),
      .bad_dllp_i           (bad_dllp),
      .replay_timeout_i     (replay_timeout),
      .replay_rollover_i    (replay_rollover),
      .msg_valid_i          (msg_valid),
      .msg_hdr_i            (msg_hdr),
      .retrain_ack_i        (retrain_ack),
      .turn_off_sent_i      (turn_off_sent)
  );

  assign ev_err_valid = event_out.err_valid;
  assign ev_err_code = event_out.err.code;
  assign ev_err_hdr = event_out.err.hdr;
  assign ev_bad_tlp = event_out.bad_tlp;
  assign ev_bad_dllp = event_out.bad_dllp;
  assign ev_replay_timeout = event_out.replay_timeout;
  assign ev_replay_rollover = event_out.replay_rollover;
  assign ev_msg_err_cor = event_out.msg_err_cor;
  assign ev_msg_err_nonfatal = event_out.msg_err_nonfatal;
  assign ev_msg_err_fatal = event_out.msg_err_fatal;
  assign ev_msg_requester_id = event_out.msg_requester_id;
  assign ev_ltr_valid = event_out.ltr_valid;
  assign ev_ltr_value = event_out.ltr_value;
  assign ev_err_hdr_lost = event_out.err_hdr_lost;
  assign ev_pm_pme = event_out.pm_pme;
  assign ev_pme_to_ack = event_out.pme_to_ack;
  assign ev_retrain_done = event_out.retrain_done;
  assign ev_link_pm_event = event_out.link_pm_event;

endmodule
