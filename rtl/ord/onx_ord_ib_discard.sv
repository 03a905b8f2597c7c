`include "onx_assert.svh"

module onx_ord_ib_discard (
    // host side
    input  logic aclk_i,
    input  logic aresetn_i,
    input  logic h_contain_i,
    output logic h_discard_o,
    output logic h_idle_o,
    // link side
    input  logic link_clk_i,
    input  logic link_rst_ni,
    input  logic l_contain_i,
    input  logic l_dl_up_i,
    input  logic l_drained_i
);

  // Inbound requests taken before a containment are discarded until the data link has restarted
  // and the link side holds none of them, however soon software releases the port. h_contain_i
  // stays high until the link side has seen the containment, so the link side marks the restart
  // as owed before the host asks. The link side answers once no restart is owed. Flow control
  // initialization waits for the same credits, so no new tlp is enqueued before the answer.
  logic contain_q, want_q, again_q, req_q;
  logic ack_host, req_link;
  logic trigger, start, done;

  assign trigger = h_contain_i && !contain_q;

  // ask only once the link side has seen every containment so far
  assign start = want_q && !h_contain_i && !req_q && !ack_host;
  assign done  = req_q && ack_host;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      contain_q <= 1'b0;
      want_q    <= 1'b0;
      again_q   <= 1'b0;
      req_q     <= 1'b0;
    end else begin
      contain_q <= h_contain_i;
      // a trigger after the request went out needs a request of its own
      if (done) begin
        want_q  <= h_contain_i || again_q;
        again_q <= 1'b0;
        req_q   <= 1'b0;
      end else begin
        want_q  <= want_q || h_contain_i;
        again_q <= (req_q && again_q) || (req_q && trigger);
        req_q   <= req_q || start;
      end
    end
  end

  assign h_discard_o = want_q;
  assign h_idle_o = !want_q && !req_q && !ack_host;

  onx_sync u_req_sync (
      .clk_i (link_clk_i),
      .rst_ni(link_rst_ni),
      .d_i   (req_q),
      .q_o   (req_link)
  );

  // link side: a containment owes a restart, which is paid once the data link has been down, is
  // up again and every tlp enqueued before has left the queue
  logic owed_q, seen_q, ack_q, restarted;

  assign restarted = seen_q && !l_contain_i && l_dl_up_i && l_drained_i;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      owed_q <= 1'b1;
      seen_q <= 1'b0;
      ack_q  <= 1'b0;
    end else begin
      owed_q <= l_contain_i || (owed_q && !restarted);
      seen_q <= owed_q && !restarted && (seen_q || !l_dl_up_i);
      ack_q  <= req_link && (ack_q || !owed_q);
    end
  end

  onx_sync u_ack_sync (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .d_i   (ack_q),
      .q_o   (ack_host)
  );

  // assertions
  `ONX_ASSERT(DiscardWhileAsked, aclk_i, aresetn_i, req_q |-> want_q)
  `ONX_ASSERT(AgainOnlyAsked, aclk_i, aresetn_i, again_q |-> req_q)
  `ONX_ASSERT(AskedAfterContain, aclk_i, aresetn_i, $rose(req_q) |-> !$past(h_contain_i))
  `ONX_ASSERT(OwedWhileContained, link_clk_i, link_rst_ni, l_contain_i |=> owed_q)
  `ONX_ASSERT(AnswerNothingOwed, link_clk_i, link_rst_ni, $rose(ack_q) |-> !$past(owed_q))
  `ONX_ASSERT(RestartAfterDown, link_clk_i, link_rst_ni,
              $fell(owed_q) |-> $past(seen_q && l_drained_i && l_dl_up_i && !l_contain_i))

endmodule
