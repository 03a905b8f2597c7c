`include "onx_assert.svh"

module onx_cpl
  import onx_pkg::*;
  import onx_dma_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned MAX_PAYLOAD_BYTES = 512,
    localparam int unsigned SLOTS = DMA_SLOTS / NUM_PORTS,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic                                      aclk_i,
    input  logic                                      aresetn_i,
    input  logic                                      test_mode_i,
    // axi master
    input  logic                                      rd_burst_valid_i,
    input  dma_rd_burst_t                             rd_burst_i,
    input  logic                                      rd_beat_valid_i,
    input  dma_rd_beat_t                              rd_beat_i,
    output logic          [NUM_PORTS-1:0]             rd_free_valid_o,
    output logic          [NUM_PORTS-1:0][SLOT_W-1:0] rd_free_slot_o,
    // dispatchers
    input  logic          [NUM_PORTS-1:0]             ur_req_valid_i,
    output logic          [NUM_PORTS-1:0]             ur_req_ready_o,
    input  ib_rd_t        [NUM_PORTS-1:0]             ur_req_i,
    // configuration and containment
    input  size_code_e    [NUM_PORTS-1:0]             port_mps_i,
    input  logic          [NUM_PORTS-1:0][      15:0] root_port_id_i,
    input  logic          [NUM_PORTS-1:0]             port_ido_cpl_i,
    input  logic          [NUM_PORTS-1:0]             port_flush_i,
    // outbound completion queues
    output logic          [NUM_PORTS-1:0]             ob_cpl_hdr_valid_o,
    input  logic          [NUM_PORTS-1:0]             ob_cpl_hdr_ready_i,
    output tlp_desc_t     [NUM_PORTS-1:0]             ob_cpl_hdr_o,
    output logic          [NUM_PORTS-1:0]             ob_cpl_data_valid_o,
    input  logic          [NUM_PORTS-1:0]             ob_cpl_data_ready_i,
    output host_beat_t    [NUM_PORTS-1:0]             ob_cpl_data_o,
    // clock gating
    output logic                                      idle_o
);

  if (NUM_PORTS < 1 || NUM_PORTS > MAX_PORTS) begin : gen_ports_check
    $error("onx_cpl: NUM_PORTS out of range");
  end

  // route bursts and beats by the port that owns the id
  logic [NUM_PORTS-1:0] burst_hit, beat_hit_d, beat_hit_q;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] beat_slot_d;
  logic [SLOT_W-1:0] beat_slot_q;
  dma_rd_burst_t burst_local_q;
  logic [NUM_PORTS-1:0] burst_hit_q;
  logic [HOST_DATA_W-1:0] beat_data_q;
  logic [1:0] beat_resp_q;
  logic beat_last_q;
  logic [SLOT_W-1:0] beat_slot_mux, burst_slot_mux;

  always_comb begin
    beat_slot_mux  = '0;
    burst_slot_mux = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      burst_hit[p] = rd_burst_valid_i && (32'(rd_burst_i.id) >= p * SLOTS) &&
                     (32'(rd_burst_i.id) < (p + 1) * SLOTS);
      beat_hit_d[p] = rd_beat_valid_i && (32'(rd_beat_i.id) >= p * SLOTS) &&
                      (32'(rd_beat_i.id) < (p + 1) * SLOTS);
      beat_slot_d[p] = SLOT_W'(32'(rd_beat_i.id) - p * SLOTS);
      if (beat_hit_d[p]) begin
        beat_slot_mux = beat_slot_d[p];
      end
      if (burst_hit[p]) begin
        burst_slot_mux = SLOT_W'(32'(rd_burst_i.id) - p * SLOTS);
      end
    end
  end

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      beat_hit_q  <= '0;
      burst_hit_q <= '0;
    end else begin
      beat_hit_q  <= beat_hit_d;
      burst_hit_q <= burst_hit;
    end
  end

  always_ff @(posedge aclk_i) begin
    if (rd_beat_valid_i) begin
      beat_slot_q <= beat_slot_mux;
      beat_data_q <= rd_beat_i.data;
      beat_resp_q <= rd_beat_i.resp;
      beat_last_q <= rd_beat_i.last;
    end
    if (rd_burst_valid_i) begin
      burst_local_q    <= rd_burst_i;
      burst_local_q.id <= M_AXI_ID_W'(burst_slot_mux);
    end
  end

  logic [NUM_PORTS-1:0] port_idle;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    onx_cpl_port #(
        .PORT             (p),
        .SLOTS            (SLOTS),
        .MAX_PAYLOAD_BYTES(MAX_PAYLOAD_BYTES)
    ) u_port (
        .clk_i              (aclk_i),
        .rst_ni             (aresetn_i),
        .test_mode_i        (test_mode_i),
        .burst_valid_i      (burst_hit_q[p]),
        .burst_i            (burst_local_q),
        .beat_valid_i       (beat_hit_q[p]),
        .beat_slot_i        (beat_slot_q),
        .beat_data_i        (beat_data_q),
        .beat_resp_i        (beat_resp_q),
        .beat_last_i        (beat_last_q),
        .free_valid_o       (rd_free_valid_o[p]),
        .free_slot_o        (rd_free_slot_o[p]),
        .ur_req_valid_i     (ur_req_valid_i[p]),
        .ur_req_ready_o     (ur_req_ready_o[p]),
        .ur_req_i           (ur_req_i[p]),
        .mps_i              (port_mps_i[p]),
        .completer_id_i     (root_port_id_i[p]),
        .ido_enable_i       (port_ido_cpl_i[p]),
        .flush_i            (port_flush_i[p]),
        .ob_cpl_hdr_valid_o (ob_cpl_hdr_valid_o[p]),
        .ob_cpl_hdr_ready_i (ob_cpl_hdr_ready_i[p]),
        .ob_cpl_hdr_o       (ob_cpl_hdr_o[p]),
        .ob_cpl_data_valid_o(ob_cpl_data_valid_o[p]),
        .ob_cpl_data_ready_i(ob_cpl_data_ready_i[p]),
        .ob_cpl_data_o      (ob_cpl_data_o[p]),
        .idle_o             (port_idle[p])
    );
  end

  assign idle_o = (&port_idle) && beat_hit_q == '0 && burst_hit_q == '0;

  // assertions
  `ONX_ASSERT(BurstIdOwned, aclk_i, aresetn_i, rd_burst_valid_i |-> (|burst_hit))
  `ONX_ASSERT(BeatIdOwned, aclk_i, aresetn_i, rd_beat_valid_i |-> (|beat_hit_d))
  `ONX_ASSERT_KNOWN(BurstValidKnown, aclk_i, aresetn_i, rd_burst_valid_i)
  `ONX_ASSERT_KNOWN(BeatValidKnown, aclk_i, aresetn_i, rd_beat_valid_i)

endmodule
