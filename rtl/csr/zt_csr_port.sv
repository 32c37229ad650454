// =============================================================================
// zt_csr_port.sv : port registers and statistics banks
// =============================================================================

module zt_csr_port
  import zt_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_rd_setup,
    input  logic       [          15:0] i_paddr,
    input  logic       [          15:0] i_addr,
    input  logic                        i_rd_dec,
    input  logic                        i_wr_done,
    input  logic       [          31:0] i_wmask,
    input  logic       [          31:0] i_wbits,
    input  logic                        i_clear_on_read,
    input  port_evt_t  [NUM_BPORTS-1:0] i_port_evt,
    input  len_evt_t   [NUM_BPORTS-1:0] i_len_evt,
    input  class_evt_t [ NUM_PORTS-1:0] i_class_evt,
    output logic                        o_hit,
    output logic       [          31:0] o_rdata,
    output port_cfg_t  [NUM_BPORTS-1:0] o_port_cfg
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [3:0] A_PORT_PAGE = 4'h1;

  // Register offsets
  localparam logic [2:0] P_CTRL = 3'd0;
  localparam logic [2:0] P_MAX_LEN = 3'd1;
  localparam logic [2:0] P_VLAN = 3'd2;
  localparam logic [2:0] P_PTP_TC = 3'd3;
  localparam logic [2:0] P_FLOOD_MASK = 3'd4;
  localparam logic [2:0] P_RX_PHY_LAT = 3'd5;
  localparam logic [2:0] P_TX_PHY_LAT = 3'd6;
  localparam logic [2:0] P_LINK_DELAY = 3'd7;

  // Word offsets of the counters and the byte counter upper words
  localparam logic [5:0] P_CNT_BASE = 6'h10;
  localparam logic [5:0] P_BYTES_HI = 6'h39;

  // Reset values
  localparam logic [2:0] CTRL_RESET = 3'h7;
  localparam logic [10:0] MAXLEN_RESET = 11'(MAX_FRAME);
  localparam logic [11:0] PVID_RESET = 12'd1;
  localparam logic [2:0] PTPTC_RESET = 3'd7;
  localparam logic [8:0] FLOOD_RESET = 9'h0FF;

  // Counters: events of the port record, transmitted frames and drops per
  // class, then the two byte counters
  localparam int NUM_PEVT = $bits(port_evt_t);
  localparam int NUM_EVT = NUM_PEVT + 2 * NUM_TC;
  localparam int NUM_WIDE = 2;
  localparam int CNT_W = 32;
  localparam int WIDE_CNT = 64;
  localparam int NUM_CNT = NUM_EVT + NUM_WIDE;
  localparam int CNT_IDX_W = $clog2(NUM_CNT);

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [NUM_BPORTS-1:0][           2:0]            port_ctrl_r;
  logic [NUM_BPORTS-1:0][     LEN_W-1:0]            max_len_r;
  logic [NUM_BPORTS-1:0][     VID_W-1:0]            pvid_r;
  logic [NUM_BPORTS-1:0][      TC_W-1:0]            def_tc_r;
  logic [NUM_BPORTS-1:0][      TC_W-1:0]            ptp_tc_r;
  logic [NUM_BPORTS-1:0][NUM_BPORTS-1:0]            flood_r;
  logic [NUM_BPORTS-1:0][          15:0]            rx_lat_r;
  logic [NUM_BPORTS-1:0][          15:0]            tx_lat_r;
  logic [NUM_BPORTS-1:0][          31:0]            link_delay_r;
  logic [NUM_BPORTS-1:0][  NUM_WIDE-1:0][CNT_W-1:0] bytes_hi_r;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic                                             is_port;
  logic [    PORT_W-1:0]                            port_sel;
  logic [NUM_BPORTS-1:0]                            port_hit;
  logic                                             is_port_cfg;
  logic [           2:0]                            port_reg;
  logic                                             is_port_cnt;
  logic [ CNT_IDX_W-1:0]                            cnt_idx;
  logic [  NUM_WIDE-1:0]                            wide_hit;
  logic                                             is_bytes_hi;
  logic [  NUM_WIDE-1:0]                            bytes_hi_hit;

  assign port_sel = i_addr[11:8];
  assign is_port     = i_addr[1:0] == 2'b00 && i_addr[15:12] == A_PORT_PAGE &&
                       port_sel <= PORT_W'(HOST_PORT);
  assign port_reg = i_addr[4:2];
  assign is_port_cfg = is_port && i_addr[7:5] == 3'b000;
  assign is_port_cnt = is_port && i_addr[7:2] >= P_CNT_BASE &&
                       i_addr[7:2] < P_CNT_BASE + 6'(NUM_CNT);
  assign cnt_idx = CNT_IDX_W'(i_addr[7:2] - P_CNT_BASE);
  assign is_bytes_hi = is_port && i_addr[7:2] >= P_BYTES_HI &&
                       i_addr[7:2] < P_BYTES_HI + 6'(NUM_WIDE);

  always_comb begin
    for (int p = 0; p < NUM_BPORTS; p++) begin
      port_hit[p] = is_port && port_sel == PORT_W'(p);
    end
    for (int w = 0; w < NUM_WIDE; w++) begin
      wide_hit[w]     = is_port_cnt && cnt_idx == CNT_IDX_W'(NUM_EVT + w);
      bytes_hi_hit[w] = is_bytes_hi && i_addr[7:2] == P_BYTES_HI + 6'(w);
    end
  end

  assign o_hit = is_port_cfg || is_port_cnt || is_bytes_hi;

  // ===========================================================================
  // Statistics banks
  // ===========================================================================

  logic [NUM_BPORTS-1:0][WIDE_CNT-1:0] port_count;
  logic [NUM_BPORTS-1:0]               cnt_clear;
  logic                                cnt_fetch;
  logic [ CNT_IDX_W-1:0]               cnt_fetch_idx;
  logic [ CNT_IDX_W-1:0]               cnt_idx_r;

  // The counter index is decoded from the raw address in the setup cycle and
  // registered, so every bank is looked up in the decode cycle from a flop.
  // Only the address bits and the page are looked at, to keep the bus inputs
  // off deep logic.
  assign cnt_fetch = i_rd_setup && i_paddr[15:12] == A_PORT_PAGE &&
                     i_paddr[7:2] >= P_CNT_BASE && i_paddr[7:2] < P_CNT_BASE + 6'(NUM_CNT);
  assign cnt_fetch_idx = CNT_IDX_W'(i_paddr[7:2] - P_CNT_BASE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_idx_r <= '0;
    end else if (cnt_fetch) begin
      cnt_idx_r <= cnt_fetch_idx;
    end
  end

  for (genvar p = 0; p < NUM_BPORTS; p++) begin : g_cnt
    logic       [ NUM_EVT-1:0]            evt;
    logic       [NUM_WIDE-1:0][LEN_W-1:0] bytes;
    class_evt_t                           class_evt;

    // Counter i is field i of the event record, counted from rx_frame
    always_comb begin
      class_evt = (p < NUM_PORTS) ? i_class_evt[p%NUM_PORTS] : '0;
      for (int i = 0; i < NUM_PEVT; i++) begin
        evt[i] = i_port_evt[p][NUM_PEVT-1-i];
      end
      for (int c = 0; c < NUM_TC; c++) begin
        evt[NUM_PEVT+c]        = class_evt.tx_frame[c];
        evt[NUM_PEVT+NUM_TC+c] = class_evt.drop[c];
      end
      bytes[0] = i_len_evt[p].rx_valid ? i_len_evt[p].rx_len : '0;
      bytes[1] = i_len_evt[p].tx_valid ? i_len_evt[p].tx_len : '0;
    end

    assign cnt_clear[p] = i_clear_on_read && i_rd_dec && is_port_cnt && port_hit[p];

    zt_csr_cnt #(
        .NUM_EVT (NUM_EVT),
        .NUM_WIDE(NUM_WIDE),
        .INC_W   (LEN_W),
        .PRE_W   (8),
        .WIDE_W  (16),
        .CNT_W   (CNT_W),
        .WIDE_CNT(WIDE_CNT)
    ) u_cnt (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_evt   (evt),
        .i_inc   (bytes),
        .i_rd_idx(cnt_idx_r),
        .i_clear (cnt_clear[p]),
        .o_count (port_count[p])
    );
  end

  // ===========================================================================
  // Read image
  // ===========================================================================

  logic [   31:0] port_image;
  logic [CNT_W-1:0] cnt_value;
  logic [   31:0] wr_image;

  // The port is picked by comparing its index with each port in turn, so
  // that the 4-bit index never reads past the ninth port
  always_comb begin
    port_image = '0;
    cnt_value  = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (port_sel == PORT_W'(p)) begin
        cnt_value = port_count[p][CNT_W-1:0];
        case (port_reg)
          P_CTRL:       port_image = 32'(port_ctrl_r[p]);
          P_MAX_LEN:    port_image = 32'(max_len_r[p]);
          P_VLAN:       port_image = {13'b0, def_tc_r[p], 4'b0, pvid_r[p]};
          P_PTP_TC:     port_image = 32'(ptp_tc_r[p]);
          P_FLOOD_MASK: port_image = 32'(flood_r[p]);
          P_RX_PHY_LAT: port_image = 32'(rx_lat_r[p]);
          P_TX_PHY_LAT: port_image = 32'(tx_lat_r[p]);
          P_LINK_DELAY: port_image = link_delay_r[p];
        endcase
        for (int w = 0; w < NUM_WIDE; w++) begin
          if (bytes_hi_hit[w]) begin
            port_image = bytes_hi_r[p][w];
          end
        end
      end
    end
  end

  // Counters bypass the write image, which needs none of their adders
  assign o_rdata  = is_port_cnt ? cnt_value : port_image;
  assign wr_image = (port_image & ~i_wmask) | i_wbits;

  // ===========================================================================
  // Register updates
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_BPORTS; p++) begin
        port_ctrl_r[p]  <= CTRL_RESET;
        max_len_r[p]    <= MAXLEN_RESET;
        pvid_r[p]       <= PVID_RESET;
        def_tc_r[p]     <= '0;
        ptp_tc_r[p]     <= PTPTC_RESET;
        flood_r[p]      <= FLOOD_RESET;
        rx_lat_r[p]     <= '0;
        tx_lat_r[p]     <= '0;
        link_delay_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_BPORTS; p++) begin
        if (i_wr_done && is_port_cfg && port_hit[p]) begin
          case (port_reg)
            P_CTRL:       port_ctrl_r[p] <= wr_image[2:0];
            P_MAX_LEN:    max_len_r[p] <= wr_image[LEN_W-1:0];
            P_VLAN: begin
              pvid_r[p]   <= wr_image[VID_W-1:0];
              def_tc_r[p] <= wr_image[18:16];
            end
            P_PTP_TC:     ptp_tc_r[p] <= wr_image[TC_W-1:0];
            P_FLOOD_MASK: flood_r[p] <= wr_image[NUM_BPORTS-1:0];
            P_RX_PHY_LAT: rx_lat_r[p] <= wr_image[15:0];
            P_TX_PHY_LAT: tx_lat_r[p] <= wr_image[15:0];
            P_LINK_DELAY: link_delay_r[p] <= wr_image;
          endcase
        end
      end
    end
  end

  // A read of a byte counter latches the upper word of the value it returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bytes_hi_r <= '0;
    end else begin
      for (int p = 0; p < NUM_BPORTS; p++) begin
        for (int w = 0; w < NUM_WIDE; w++) begin
          if (i_rd_dec && port_hit[p] && wide_hit[w]) begin
            bytes_hi_r[p][w] <= port_count[p][WIDE_CNT-1:CNT_W];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Configuration outputs
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_BPORTS; p++) begin
      o_port_cfg[p].rx_en      = port_ctrl_r[p][0];
      o_port_cfg[p].tx_en      = port_ctrl_r[p][1];
      o_port_cfg[p].learn_en   = port_ctrl_r[p][2];
      o_port_cfg[p].max_len    = max_len_r[p];
      o_port_cfg[p].pvid       = pvid_r[p];
      o_port_cfg[p].def_tc     = def_tc_r[p];
      o_port_cfg[p].ptp_tc     = ptp_tc_r[p];
      o_port_cfg[p].flood_mask = flood_r[p];
      o_port_cfg[p].rx_phy_lat = rx_lat_r[p];
      o_port_cfg[p].tx_phy_lat = tx_lat_r[p];
      o_port_cfg[p].link_delay = link_delay_r[p];
    end
  end

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_paddr[11:8], i_paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The registered index is that of every counter read
  a_cnt_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_dec && is_port_cnt) |-> ($past(
      cnt_fetch
  ) && cnt_idx_r == cnt_idx));

  // An upper word is latched only by a read of its own counter
  a_bytes_hi_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      bytes_hi_r
  ) |-> $past(
      i_rd_dec && is_port_cnt && wide_hit != '0
  ));

`endif

endmodule
