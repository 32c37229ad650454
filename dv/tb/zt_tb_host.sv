// =============================================================================
// zt_tb_host.sv : host stream driver and monitor
// =============================================================================

module zt_tb_host
  import zt_tb_pkg::*;
  import zt_pkg::HTX_USER_W;
  import zt_pkg::HRX_USER_W;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  output logic                  o_htx_tvalid,
  input  logic                  i_htx_tready,
  output logic [31:0]           o_htx_tdata,
  output logic [3:0]            o_htx_tkeep,
  output logic                  o_htx_tlast,
  output logic [HTX_USER_W-1:0] o_htx_tuser,
  input  logic                  i_hrx_tvalid,
  output logic                  o_hrx_tready,
  input  logic [31:0]           i_hrx_tdata,
  input  logic [3:0]            i_hrx_tkeep,
  input  logic                  i_hrx_tlast,
  input  logic [HRX_USER_W-1:0] i_hrx_tuser
);

  timeunit 1ps;
  timeprecision 1fs;


  realtime first_tready_ps = -1.0;
  realtime first_tvalid_ps = -1.0;

  // ===========================================================================
  // Transmit stream
  // ===========================================================================

  initial begin
    o_htx_tvalid = 1'b0;
    o_htx_tdata  = '0;
    o_htx_tkeep  = '0;
    o_htx_tlast  = 1'b0;
    o_htx_tuser  = '0;
    wait (htx_mbx != null);
    forever begin
      zt_host_frame h;
      int           beats;
      automatic bit           aborted = 1'b0;

      htx_mbx.get(h);
      @(posedge i_clk);
      repeat (h.gap_cycles) @(posedge i_clk);
      beats = (h.data.size() + 3) / 4;
      for (int k = 0; k < beats; k++) begin
        automatic logic [31:0] data = '0;
        automatic logic [3:0]  keep = '0;
        for (int b = 0; b < 4; b++) begin
          if (4 * k + b < h.data.size()) begin
            data[8*b +: 8] = h.data[4 * k + b];
            keep[b] = 1'b1;
          end
        end
        o_htx_tvalid <= 1'b1;
        o_htx_tdata  <= data;
        o_htx_tkeep  <= keep;
        o_htx_tlast  <= (k == beats - 1);
        o_htx_tuser  <= (k == 0) ? HTX_USER_W'(h.tuser()) : '0;
        forever begin
          @(posedge i_clk);
          if (!i_rst_n && k > 0) begin
            aborted = 1'b1;
            break;
          end
          if (i_htx_tready && i_rst_n)
            break;
        end
        if (aborted)
          break;
        if (k == h.pause_beat && k != beats - 1) begin
          o_htx_tvalid <= 1'b0;
          repeat (h.pause_cycles) @(posedge i_clk);
        end
        if (k == 0) begin
          h.start_ps = $realtime;
          h.id = model_host_ingress(h.data, h.tuser(), to_fs($realtime));
          sb.add(h.id);
        end
      end
      o_htx_tvalid <= 1'b0;
      o_htx_tlast  <= 1'b0;
      o_htx_tuser  <= '0;
      h.sent = 1'b1;
      htx_pending--;
      if (h.done != null)
        void'(h.done.try_put(1));
    end
  end

  // ===========================================================================
  // Receive stream
  // ===========================================================================

  initial begin
    automatic bit           in_frame = 1'b0;
    automatic int           reset_edges = 0;
    byte unsigned stream[$];
    bit [87:0]    user;
    realtime      start_ps;

    tb_seed_stream("host.hrx_ready");
    o_hrx_tready = 1'b0;
    forever begin
      @(posedge i_clk);
      // the reset reaches the core RST_ASSERT_LATENCY edges late, and the
      // edge after that may still see old outputs
      if (!i_rst_n) begin
        reset_edges++;
        if (i_hrx_tvalid && reset_edges > 1 + RST_ASSERT_LATENCY)
          tb_error("o_hrx_tvalid high during core reset");
        if (i_htx_tready && reset_edges > 1 + RST_ASSERT_LATENCY)
          tb_error("o_htx_tready high during core reset");
        in_frame = 1'b0;
        first_tready_ps = -1.0;
        first_tvalid_ps = -1.0;
        o_hrx_tready <= ($urandom_range(0, 99) < hrx_ready_pct);
        continue;
      end
      reset_edges = 0;
      if (i_htx_tready && first_tready_ps < 0.0)
        first_tready_ps = $realtime;
      if (i_hrx_tvalid && first_tvalid_ps < 0.0)
        first_tvalid_ps = $realtime;

      if (i_hrx_tvalid && o_hrx_tready) begin
        if (!in_frame) begin
          in_frame = 1'b1;
          stream.delete();
          user = 88'(i_hrx_tuser);
          start_ps = $realtime;
        end else if (i_hrx_tuser != '0) begin
          tb_error("o_hrx_tuser not zero after the first beat");
        end
        if (!(i_hrx_tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}))
          tb_error($sformatf("o_hrx_tkeep 0x%x not contiguous", i_hrx_tkeep));
        for (int b = 0; b < 4; b++)
          if (i_hrx_tkeep[b])
            stream.push_back(i_hrx_tdata[8*b +: 8]);
        if (i_hrx_tlast) begin
          automatic zt_tx_frame f = new();
          in_frame = 1'b0;
          f.port = HOST;
          f.data = new[stream.size()];
          foreach (f.data[i])
            f.data[i] = stream[i];
          f.first_ps = start_ps;
          f.sfd_ps = start_ps;
          f.tx_er = 1'b0;
          f.hrx_user = user;
          tx_publish(f);
        end
      end
      o_hrx_tready <= ($urandom_range(0, 99) < hrx_ready_pct);
    end
  end

endmodule
