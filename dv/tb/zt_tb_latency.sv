// =============================================================================
// zt_tb_latency.sv : per-stage latency probe of one port pair
// =============================================================================

module zt_tb_latency
  import zt_pkg::*;
#(
  parameter int IN_PORT  = 0,
  parameter int OUT_PORT = 7,
  parameter int CLASS    = 7
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input logic      i_enable,
  input logic      i_rx_dv,
  input rx_beat_t  i_rx_beat,
  input dec_t      i_dec,
  input qhead_t    i_qhead,
  input eg_grant_t i_grant,
  input eg_word_t  i_eg_word,
  input tx_beat_t  i_tx_beat,
  input logic      i_tx_en
);

  // ===========================================================================
  // Stages, each the first event after the one before
  // ===========================================================================

  localparam int STAGES = 8;

  string stage_name[STAGES] = '{
    "rx_preamble", "rx_beat", "decision", "enqueue", "grant", "first_read", "tx_beat", "tx_preamble"
  };

  longint unsigned cycle;
  longint unsigned stamp[STAGES];
  longint unsigned worst[STAGES];
  int              stage;
  int              frames;
  logic            rx_dv_r;
  logic            tx_en_r;

  function automatic logic seen(int s);
    case (s)
      0: return i_rx_dv && !rx_dv_r;
      1: return i_rx_beat.valid && i_rx_beat.sof;
      2: return i_dec.valid && i_dec.in_port == PORT_W'(IN_PORT) && i_dec.dest[OUT_PORT] &&
                i_dec.tc == TC_W'(CLASS);
      3: return i_qhead.valid;
      4: return i_grant.valid && !i_grant.local_src && i_grant.tc == TC_W'(CLASS);
      5: return i_eg_word.valid && i_eg_word.sof;
      6: return i_tx_beat.valid && i_tx_beat.sof;
      default: return i_tx_en && !tx_en_r;
    endcase
  endfunction

  initial begin
    stage  = 0;
    frames = 0;
    cycle  = 0;
    for (int s = 0; s < STAGES; s++) worst[s] = 0;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    rx_dv_r <= i_rx_dv;
    tx_en_r <= i_tx_en;
    if (!i_rst_n || !i_enable) begin
      stage = 0;
    end else begin
      // A decision of the port that is not the probe's starts over
      if (stage == 2 && i_dec.valid && i_dec.in_port == PORT_W'(IN_PORT) && !seen(2)) begin
        stage = 0;
      end

      // Several stages may fall in one cycle
      while (stage < STAGES && seen(stage)) begin
        stamp[stage] = cycle;
        stage++;
      end
      if (stage == STAGES) begin
        frames++;
        for (int s = 1; s < STAGES; s++) begin
          if (stamp[s] - stamp[s-1] > worst[s]) worst[s] = stamp[s] - stamp[s-1];
        end
        if (stamp[STAGES-1] - stamp[0] > worst[0]) worst[0] = stamp[STAGES-1] - stamp[0];
        stage = 0;
      end
    end
  end

  final begin
    if (i_enable) begin
      $display("MEASURE latency_frames %0d", frames);
      for (int s = 1; s < STAGES; s++) begin
        $display("MEASURE latency_stage_cycles %s_to_%s %0d", stage_name[s-1], stage_name[s],
                 worst[s]);
      end
      $display("MEASURE latency_stage_cycles total %0d", worst[0]);
    end
  end

endmodule
