// =============================================================================
// zt_tb_phy.sv : PHY model of one MAC port
// =============================================================================

module zt_tb_phy
  import zt_tb_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_rx_clk,
  output logic        o_rx_rst_n,
  output logic [15:0] o_rx_data,
  output logic [1:0]  o_rx_dv,
  output logic [1:0]  o_rx_er,
  input  logic [15:0] i_tx_data,
  input  logic [1:0]  i_tx_en,
  input  logic [1:0]  i_tx_er
);

  timeunit 1ps;
  timeprecision 1fs;


  // ===========================================================================
  // Receive clock
  // ===========================================================================

  real     ppm;
  realtime period_ps;
  realtime next_rise_ps;

  initial begin
    automatic int cycles = 0;
    tb_seed_stream($sformatf("phy%0d.drift", PORT));
    o_rx_clk = 1'b0;
    #(1.0);
    ppm = rx_ppm[PORT];
    #(1000.0 * (PORT + 1) + 977.0 * PORT);
    forever begin
      period_ps = CYCLE_PS * (1.0 + ppm * 1.0e-6);
      next_rise_ps = $realtime + period_ps;
      o_rx_clk = 1'b1;
      #(period_ps / 2.0);
      o_rx_clk = 1'b0;
      #(next_rise_ps - $realtime);
      cycles++;

      // Random walk of the offset, bounded by the PHY's +-100 ppm.
      if (cycles % 256 == 0) begin
        ppm += ($urandom_range(0, 1) ? rx_ppm_drift : -rx_ppm_drift) * 0.25;
        if (ppm > 100.0) ppm = 100.0;
        if (ppm < -100.0) ppm = -100.0;
      end
    end
  end

  // ===========================================================================
  // Receive driver
  // ===========================================================================

  task automatic classify_core(zt_rx_frame f, realtime sfd_sample_ps, output int hints);
    hints = f.hints;
    if (sfd_sample_ps <= core_reset_end_ps + (1 + RST_LATENCY) * CYCLE_PS ||
        sfd_sample_ps < init_lo_ps - 8 * CYCLE_PS)
      hints |= HINT_NO_DELIVERY;
    else if (sfd_sample_ps <= init_hi_ps + 8 * CYCLE_PS)
      hints |= HINT_CORE_WINDOW;
  endtask

  task automatic model_call(zt_rx_frame f, realtime sfd_sample_ps, int sfd_beat, int pre_beats_lane);
    int err_kind = ERR_NONE;
    int err_pos = -1;
    int hints = f.hints;
    realtime lo = rx_reset_lo_ps[PORT];
    realtime hi = rx_reset_hi_ps[PORT];

    if (f.phy_er_pos >= 0) begin
      err_kind = ERR_PHY;
      err_pos = f.phy_er_pos;
    end

    // receive reset planned across this frame
    if (lo >= 0.0 && lo <= f.end_ps && hi >= f.first_ps - 1.0) begin
      if (lo <= sfd_sample_ps) begin
        if (hi >= sfd_sample_ps)
          hints |= HINT_NO_DELIVERY;
        else
          hints |= HINT_CORE_WINDOW;
      end else begin
        int pos = 2 * int'((lo - sfd_sample_ps) / period_ps) - 2;
        if (pos < 0) pos = 0;
        if (err_kind == ERR_NONE || pos < err_pos) begin
          err_kind = ERR_RESET;
          err_pos = pos;
        end
      end
    end

    if (core_pending) begin
      fork
        begin
          int core_hints;
          wait (!core_pending);
          classify_core(f, sfd_sample_ps, core_hints);
          f.id = model_ingress(PORT, f.data, to_fs(f.sfd_ps), to_fs(f.end_ps), err_kind,
                                  err_pos, hints | core_hints);
          sb.add(f.id);
        end
      join_none
    end else begin
      f.id = model_ingress(PORT, f.data, to_fs(f.sfd_ps), to_fs(f.end_ps), err_kind, err_pos,
                              hints);
      sb.add(f.id);
    end
  endtask

  initial begin
    o_rx_data = '0;
    o_rx_dv   = '0;
    o_rx_er   = '0;
    wait (rx_mbx[PORT] != null);
    @(posedge o_rx_clk);
    forever begin
      zt_rx_frame   f;
      byte unsigned stream[];
      int           pre;
      int           n;
      int           beats;
      int           sfd_index;
      realtime      sfd_sample_ps;

      if (rx_mbx[PORT].num() == 0) begin
        @(posedge o_rx_clk);
        o_rx_dv   <= '0;
        o_rx_er   <= '0;
        o_rx_data <= '0;
        continue;
      end
      rx_mbx[PORT].get(f);

      // start time and inter-frame gap
      while (f.start_ps > 0.0 && next_rise_ps <= f.start_ps) begin
        @(posedge o_rx_clk);
        o_rx_dv   <= '0;
        o_rx_er   <= '0;
        o_rx_data <= '0;
      end
      // at least one idle beat separates two frames
      if (f.gap_beats == 0 && o_rx_dv != 2'b00) begin
        @(posedge o_rx_clk);
        o_rx_dv   <= '0;
        o_rx_er   <= '0;
        o_rx_data <= '0;
      end
      for (int g = 0; g < f.gap_beats; g++) begin
        @(posedge o_rx_clk);
        o_rx_dv   <= '0;
        o_rx_er   <= '0;
        o_rx_data <= '0;
      end

      pre = f.preamble_len;
      n = pre + 1 + f.data.size();
      stream = new[n];
      for (int i = 0; i < pre; i++) stream[i] = 8'h55;
      stream[pre] = 8'hD5;
      for (int i = 0; i < f.data.size(); i++) stream[pre + 1 + i] = f.data[i];
      beats = (n + f.lane + 1) / 2;
      sfd_index = pre;

      for (int k = 0; k < beats; k++) begin
        logic [15:0] data;
        logic [1:0]  dv;
        logic [1:0]  er;
        @(posedge o_rx_clk);
        data = '0;
        dv   = '0;
        er   = '0;
        for (int l = 0; l < 2; l++) begin
          automatic int s = 2 * k + l - f.lane;
          if (s >= 0 && s < n) begin
            data[8*l +: 8] = stream[s];
            dv[l] = 1'b1;
            if (f.phy_er_pos >= 0 && s - pre - 1 == f.phy_er_pos)
              er[l] = 1'b1;
            if (s == 0)
              f.first_ps = next_rise_ps + l * LANE_PS;
            if (s == sfd_index) begin
              sfd_sample_ps = next_rise_ps;
              f.sfd_ps = next_rise_ps + l * LANE_PS - phy_rx_lat_ps[PORT];
              f.end_ps = next_rise_ps + period_ps * ((n - 1 + f.lane) / 2 - k);
              model_call(f, sfd_sample_ps, k, l);
            end
          end
        end
        o_rx_data <= data;
        o_rx_dv   <= dv;
        o_rx_er   <= er;
      end
      f.sent = 1'b1;
      rx_pending[PORT]--;
      if (f.done != null)
        void'(f.done.try_put(1));
    end
  end

  // ===========================================================================
  // Receive reset
  // ===========================================================================

  // The reset is asserted at the first edge at or after rx_reset_at_ps and
  // released at the first edge at or after rx_reset_release_ps. The window of
  // edges that sample it low replaces the planned one as it happens.
  initial begin
    o_rx_rst_n = 1'b0;
    repeat (12) @(posedge o_rx_clk);
    o_rx_rst_n <= 1'b1;
    forever begin
      wait (rx_reset_at_ps[PORT] > 0.0);
      while ($realtime < rx_reset_at_ps[PORT])
        @(posedge o_rx_clk);
      o_rx_rst_n <= 1'b0;
      rx_reset_lo_ps[PORT] = next_rise_ps + RST_ASSERT_LATENCY * period_ps;
      @(posedge o_rx_clk);
      while ($realtime < rx_reset_release_ps[PORT])
        @(posedge o_rx_clk);
      o_rx_rst_n <= 1'b1;
      rx_reset_hi_ps[PORT] = $realtime + RST_LATENCY * period_ps;
      rx_reset_at_ps[PORT] = 0.0;
      rx_reset_done_ps[PORT] = next_rise_ps + RST_LATENCY * period_ps;
    end
  end

  // ===========================================================================
  // Transmit monitor
  // ===========================================================================

  initial begin
    automatic bit           in_frame = 1'b0;
    automatic bit           had_frame = 1'b0;
    bit           tx_er_seen;
    automatic int           idle_bytes = 0;
    automatic int           reset_edges = 0;
    byte unsigned stream[$];
    realtime      first_ps;
    realtime      sfd_ps;
    automatic realtime      launch_ps = 0.0;

    forever begin
      @(posedge i_clk);

      // core reset, the frame on the wire is cut
      if (!i_rst_n) begin
        reset_edges++;
        if (in_frame) begin
          sb.truncated[PORT]++;
          in_frame = 1'b0;
        end
        if (reset_edges >= 3 + RST_ASSERT_LATENCY && i_tx_en != 2'b00)
          tb_error($sformatf("port %0d: o_tx_en active during core reset", PORT));
        had_frame = 1'b0;
        idle_bytes = 0;
        launch_ps = $realtime;
        continue;
      end
      reset_edges = 0;

      for (int l = 0; l < 2; l++) begin
        if (i_tx_en[l]) begin
          if (!in_frame) begin
            if (had_frame && idle_bytes < 12)
              tb_error($sformatf("port %0d: inter-frame gap of %0d bytes", PORT, idle_bytes));
            in_frame = 1'b1;
            tx_er_seen = 1'b0;
            stream.delete();
            first_ps = launch_ps + l * LANE_PS;
          end
          if (stream.size() == 7)
            sfd_ps = launch_ps + l * LANE_PS + phy_tx_lat_ps[PORT];
          stream.push_back(i_tx_data[8*l +: 8]);
          if (i_tx_er[l])
            tx_er_seen = 1'b1;
          idle_bytes = 0;
        end else begin
          if (i_tx_er[l])
            tb_error($sformatf("port %0d: o_tx_er without o_tx_en", PORT));
          if (in_frame) begin
            automatic zt_tx_frame f = new();
            automatic bit preamble_ok = stream.size() >= 8 && stream[7] == 8'hD5;
            in_frame = 1'b0;
            had_frame = 1'b1;
            for (int i = 0; i < 7 && i < stream.size(); i++)
              if (stream[i] != 8'h55)
                preamble_ok = 1'b0;
            if (!preamble_ok) begin
              tb_error($sformatf("port %0d: frame without 7 preamble bytes and SFD, %0d bytes", PORT,
                                 stream.size()));
            end else begin
              f.port = PORT;
              f.data = new[stream.size() - 8];
              foreach (f.data[i])
                f.data[i] = stream[i + 8];
              f.first_ps = first_ps;
              f.sfd_ps = sfd_ps;
              f.tx_er = tx_er_seen;
              f.hrx_user = '0;
              tx_publish(f);
            end
          end
          idle_bytes++;
        end
      end
      launch_ps = $realtime;
    end
  end

endmodule
