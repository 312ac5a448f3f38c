// AXI4 rules at the shared master: handshakes, fixed fields, W order, 4 KiB bursts and reads after writes.
module rrm_axi_checker (
    input wire clk,
    input wire rst_n,

    // CLIENT SIDE
    input wire         axc0_arvalid,
    input wire         axc0_arready,
    input wire         axc0_rvalid,
    input wire         axc0_rready,
    input wire [255:0] axc0_rdata,
    input wire [  1:0] axc0_rresp,
    input wire         axc0_rlast,
    input wire         axc0_awvalid,
    input wire         axc0_awready,
    input wire [  7:0] axc0_awlen,
    input wire         axc0_wvalid,
    input wire         axc0_wready,
    input wire         axc0_wlast,
    input wire         axc0_bvalid,
    input wire         axc0_bready,
    input wire [  1:0] axc0_bresp,
    input wire         axc1_arvalid,
    input wire         axc1_arready,
    input wire         axc1_rvalid,
    input wire         axc1_rready,
    input wire [255:0] axc1_rdata,
    input wire [  1:0] axc1_rresp,
    input wire         axc1_rlast,
    input wire         axc1_awvalid,
    input wire         axc1_awready,
    input wire [  7:0] axc1_awlen,
    input wire         axc1_wvalid,
    input wire         axc1_wready,
    input wire         axc1_wlast,
    input wire         axc1_bvalid,
    input wire         axc1_bready,
    input wire [  1:0] axc1_bresp,

    // MASTER SIDE
    input wire [  3:0] m_axi_awid,
    input wire [ 47:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [255:0] m_axi_wdata,
    input wire [ 31:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [  3:0] m_axi_bid,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire [  3:0] m_axi_arid,
    input wire [ 47:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire [  2:0] m_axi_arsize,
    input wire [  1:0] m_axi_arburst,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready
);

  // NO TRANSFER DURING RESET
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !axc0_arready && !axc0_awready && !axc0_wready && !axc1_arready && !axc1_awready &&
      !axc1_wready && !m_axi_rready && !m_axi_bready);

  a_no_valid_after_reset :
  assert property (@(posedge clk) !rst_n |=>
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !axc0_rvalid && !axc1_rvalid &&
      !axc0_bvalid && !axc1_bvalid);

  // MASTER HANDSHAKES
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ));

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  // CLIENT HANDSHAKES
  a_r0_held :
  assert property (@(posedge clk) disable iff (!rst_n) axc0_rvalid && !axc0_rready |=>
      axc0_rvalid && $stable(
      axc0_rdata
  ) && $stable(
      axc0_rresp
  ) && $stable(
      axc0_rlast
  ));

  a_r1_held :
  assert property (@(posedge clk) disable iff (!rst_n) axc1_rvalid && !axc1_rready |=>
      axc1_rvalid && $stable(
      axc1_rdata
  ) && $stable(
      axc1_rresp
  ) && $stable(
      axc1_rlast
  ));

  a_b0_held :
  assert property (@(posedge clk) disable iff (!rst_n) axc0_bvalid && !axc0_bready |=>
      axc0_bvalid && $stable(
      axc0_bresp
  ));

  a_b1_held :
  assert property (@(posedge clk) disable iff (!rst_n) axc1_bvalid && !axc1_bready |=>
      axc1_bvalid && $stable(
      axc1_bresp
  ));

  // FIXED FIELDS
  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (m_axi_arsize == 3'd5) && (m_axi_arburst == 2'b01) && (m_axi_arid[2:0] == 3'd0) &&
      (m_axi_araddr[4:0] == 5'd0));

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (m_axi_awsize == 3'd5) && (m_axi_awburst == 2'b01) && (m_axi_awid[2:0] == 3'd0) &&
      (m_axi_awaddr[4:0] == 5'd0));

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (m_axi_wstrb == 32'hFFFF_FFFF));

  // 4 KIB BOUNDARY
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      ({1'b0, m_axi_araddr[11:0]} + (({5'd0, m_axi_arlen} + 13'd1) << 5)) <= 13'h1000);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      ({1'b0, m_axi_awaddr[11:0]} + (({5'd0, m_axi_awlen} + 13'd1) << 5)) <= 13'h1000);

  // W ORDER
  // Client W beats must follow the order of the client AW grants, and each burst
  // must carry exactly its length.
  int unsigned aw_client_q[$];
  int unsigned aw_len_q   [$];
  int unsigned w_beat;
  // Master-side writes whose response is still out, per ID, for the read-after-write rule.
  longint unsigned wr_lo_q[2][$];
  longint unsigned wr_hi_q[2][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_client_q.delete();
      aw_len_q.delete();
      w_beat <= 0;
      wr_lo_q[0].delete();
      wr_lo_q[1].delete();
      wr_hi_q[0].delete();
      wr_hi_q[1].delete();
    end else begin
      if (axc0_wvalid && axc0_wready) begin
        a_w0_order : assert (aw_client_q.size() > 0 && aw_client_q[0] == 0);
      end
      if (axc1_wvalid && axc1_wready) begin
        a_w1_order : assert (aw_client_q.size() > 0 && aw_client_q[0] == 1);
      end
      if ((axc0_wvalid && axc0_wready) || (axc1_wvalid && axc1_wready)) begin
        if (aw_len_q.size() > 0) begin
          a_w_last :
          assert ((axc0_wvalid && axc0_wready ? axc0_wlast : axc1_wlast) == (w_beat == aw_len_q[0]));
          if (w_beat == aw_len_q[0]) begin
            w_beat <= 0;
            void'(aw_client_q.pop_front());
            void'(aw_len_q.pop_front());
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end
      if (axc0_awvalid && axc0_awready) begin
        aw_client_q.push_back(0);
        aw_len_q.push_back(axc0_awlen);
      end
      if (axc1_awvalid && axc1_awready) begin
        aw_client_q.push_back(1);
        aw_len_q.push_back(axc1_awlen);
      end

      // Reads after writes
      if (m_axi_arvalid && m_axi_arready) begin
        longint unsigned lo;
        longint unsigned hi;
        lo = m_axi_araddr;
        hi = lo + (longint'(m_axi_arlen) + 1) * 32;
        for (int id = 0; id < 2; id++) begin
          for (int i = 0; i < wr_lo_q[id].size(); i++) begin
            a_read_after_write :
            assert (hi <= wr_lo_q[id][i] || lo >= wr_hi_q[id][i])
            else $error("read [%h,%h) overlaps a write without its response", lo, hi);
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        int id;
        id = m_axi_bid[3];
        a_b_expected : assert (wr_lo_q[id].size() > 0);
        if (wr_lo_q[id].size() > 0) begin
          void'(wr_lo_q[id].pop_front());
          void'(wr_hi_q[id].pop_front());
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        int id;
        id = m_axi_awid[3];
        wr_lo_q[id].push_back(m_axi_awaddr);
        wr_hi_q[id].push_back(longint'(m_axi_awaddr) + (longint'(m_axi_awlen) + 1) * 32);
      end
    end
  end

  a_r_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_rready);

  a_r_beat_routed :
  assert property (@(posedge clk) disable iff (!rst_n) !(axc0_rvalid && axc1_rvalid));

  a_b_beat_routed :
  assert property (@(posedge clk) disable iff (!rst_n) !(axc0_bvalid && axc1_bvalid));

endmodule

bind rrm_axi rrm_axi_checker u_rrm_axi_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .axc0_arvalid (axc0_arvalid),
    .axc0_arready (axc0_arready),
    .axc0_rvalid  (axc0_rvalid),
    .axc0_rready  (axc0_rready),
    .axc0_rdata   (axc0_rdata),
    .axc0_rresp   (axc0_rresp),
    .axc0_rlast   (axc0_rlast),
    .axc0_awvalid (axc0_awvalid),
    .axc0_awready (axc0_awready),
    .axc0_awlen   (axc0_awlen),
    .axc0_wvalid  (axc0_wvalid),
    .axc0_wready  (axc0_wready),
    .axc0_wlast   (axc0_wlast),
    .axc0_bvalid  (axc0_bvalid),
    .axc0_bready  (axc0_bready),
    .axc0_bresp   (axc0_bresp),
    .axc1_arvalid (axc1_arvalid),
    .axc1_arready (axc1_arready),
    .axc1_rvalid  (axc1_rvalid),
    .axc1_rready  (axc1_rready),
    .axc1_rdata   (axc1_rdata),
    .axc1_rresp   (axc1_rresp),
    .axc1_rlast   (axc1_rlast),
    .axc1_awvalid (axc1_awvalid),
    .axc1_awready (axc1_awready),
    .axc1_awlen   (axc1_awlen),
    .axc1_wvalid  (axc1_wvalid),
    .axc1_wready  (axc1_wready),
    .axc1_wlast   (axc1_wlast),
    .axc1_bvalid  (axc1_bvalid),
    .axc1_bready  (axc1_bready),
    .axc1_bresp   (axc1_bresp),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
