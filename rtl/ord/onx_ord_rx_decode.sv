`include "onx_assert.svh"

module onx_ord_rx_decode
  import onx_pkg::*;
  import onx_ord_pkg::*;
(
    input  size_code_e                   mps_i,
    input  logic       [LINK_DATA_W-1:0] first_beat_i,
    output rx_info_t                     info_o
);

  tlp_hdr_t hdr;
  tlp_dw0_t dw0;
  req_dw1_t req;
  msg_dw1_t msg;
  logic [LEN_W-1:0] len;
  logic [LEN_W:0] mps_dws;
  logic [9:0] dw_offset;
  logic [10:0] req_dws;
  logic has_data, hdr4, too_long, crosses_page, bad_be;
  logic vendor;
  logic unused_fields;

  // header dwords in specification bit order
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      hdr[i] = dw_swap(first_beat_i[DW_W*i+:DW_W]);
    end
  end

  assign dw0 = tlp_dw0_t'(hdr[0]);
  assign req = req_dw1_t'(hdr[1]);
  assign msg = msg_dw1_t'(hdr[1]);
  assign has_data = dw0.fmt[1];
  assign hdr4 = dw0.fmt[0];
  assign len = payload_dws(has_data, dw0.length);
  assign mps_dws = (LEN_W + 1)'(size_bytes(mps_i) >> 2);
  assign too_long = has_data && ({1'b0, len} > mps_dws);

  // memory requests: offset of the first dword in its 4 KiB page
  assign dw_offset = hdr4 ? hdr[3][11:2] : hdr[2][11:2];
  assign req_dws = (dw0.length == '0) ? 11'd1024 : {1'b0, dw0.length};
  assign crosses_page = (32'(dw_offset) + 32'(req_dws)) > 32'd1024;
  assign bad_be = (dw0.length == 10'd1) ? (req.last_be != '0) :
                  (req.first_be == '0 || req.last_be == '0);
  assign vendor = msg.code inside {MSG_VENDOR_0, MSG_VENDOR_1};

  assign unused_fields = ^{req.requester_id, req.tag, msg.requester_id, msg.tag, dw0};

  always_comb begin
    info_o = '0;
    info_o.hdr = hdr;
    info_o.hdr4 = hdr4;
    info_o.td = dw0.td;
    info_o.len = len;
    info_o.route = RX_DISCARD;
    info_o.cls = CLASS_P;
    info_o.err = ERR_NONE;

    if (dw0.fmt[2]) begin
      // tlp prefixes are not supported
      info_o.err = ERR_MALFORMED;
    end else if (dw0.tlp_type[4:3] == 2'b10) begin
      info_o.cls = CLASS_P;
      if (!hdr4 || too_long || (dw0.tc != '0 && !vendor)) begin
        info_o.err = ERR_MALFORMED;
      end else begin
        unique case (msg.code)
          MSG_ASSERT_INTA, MSG_ASSERT_INTB, MSG_ASSERT_INTC, MSG_ASSERT_INTD,
          MSG_DEASSERT_INTA, MSG_DEASSERT_INTB, MSG_DEASSERT_INTC, MSG_DEASSERT_INTD,
          MSG_PM_PME, MSG_PME_TO_ACK: begin
            if (has_data) begin
              info_o.err = ERR_MALFORMED;
            end else begin
              info_o.route = RX_POSTED;
            end
          end
          MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL, MSG_LTR, MSG_UNLOCK, MSG_VENDOR_1: begin
            info_o.route = RX_EVENT;
          end
          default: begin
            info_o.err = ERR_UNSUPPORTED;
          end
        endcase
      end
    end else begin
      unique case (dw0.tlp_type)
        TYPE_MEM: begin
          if (has_data) begin
            info_o.cls = CLASS_P;
            if (too_long || crosses_page || bad_be) begin
              info_o.err = ERR_MALFORMED;
            end else if (dw0.at != '0) begin
              // address translation is not supported
              info_o.err = ERR_UNSUPPORTED;
            end else if (dw0.ep) begin
              info_o.err = ERR_POISONED;
            end else begin
              info_o.route = RX_POSTED;
            end
          end else begin
            info_o.cls = CLASS_NP;
            if (crosses_page || bad_be) begin
              info_o.err = ERR_MALFORMED;
            end else if (dw0.at != '0) begin
              info_o.route = RX_NP;
              info_o.ur = 1'b1;
              info_o.err = ERR_UNSUPPORTED;
            end else begin
              info_o.route = RX_NP;
            end
          end
        end
        TYPE_MEM_LK, TYPE_IO, TYPE_CFG0, TYPE_CFG1, TYPE_FETCHADD, TYPE_SWAP, TYPE_CAS: begin
          // requests a root port does not complete are queued for an unsupported-request completion
          info_o.cls = CLASS_NP;
          if ((dw0.tlp_type == TYPE_MEM_LK && has_data) ||
              (dw0.tlp_type inside {TYPE_IO, TYPE_CFG0, TYPE_CFG1} &&
               (hdr4 || dw0.length != 10'd1 || req.last_be != '0)) ||
              (dw0.tlp_type inside {TYPE_FETCHADD, TYPE_SWAP, TYPE_CAS} && !has_data)) begin
            info_o.err = ERR_MALFORMED;
          end else begin
            info_o.route = RX_NP;
            info_o.ur = 1'b1;
            info_o.err = ERR_UNSUPPORTED;
          end
        end
        TYPE_CPL: begin
          info_o.cls = CLASS_CPL;
          if (hdr4 || too_long) begin
            info_o.err = ERR_MALFORMED;
          end else begin
            info_o.route = RX_CPL;
          end
        end
        TYPE_CPL_LK: begin
          // no locked request is ever sent
          info_o.cls = CLASS_CPL;
          info_o.err = hdr4 ? ERR_MALFORMED : ERR_UNEXPECTED_CPL;
        end
        default: begin
          info_o.err = ERR_MALFORMED;
        end
      endcase
    end
  end

endmodule
