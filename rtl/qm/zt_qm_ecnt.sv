// =============================================================================
// zt_qm_ecnt.sv : egress count RAM of multicast frames
// =============================================================================

module zt_qm_ecnt
  import zt_pkg::*;
#(
    parameter int NUM_BPORTS = zt_pkg::NUM_BPORTS,
    parameter int NUM_CELLS  = zt_pkg::NUM_CELLS,
    parameter int CELL_W     = zt_pkg::CELL_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Copies of a frame at its decision, always accepted
    input logic                  i_set,
    input logic [    CELL_W-1:0] i_set_id,
    input logic [NUM_BPORTS-1:0] i_set_mask,

    // One copy sent, from the readers
    input  logic [NUM_BPORTS-1:0]             i_req,
    input  logic [NUM_BPORTS-1:0][CELL_W-1:0] i_id,
    output logic [NUM_BPORTS-1:0]             o_gnt,
    output logic [NUM_BPORTS-1:0]             o_done,
    output logic                              o_last
);

  localparam int ECNT_W = 4;

  // One read-decrement-write every two cycles: the pick reads the count, and
  // the cycle after writes it back unless it reached zero. Decision writes go
  // first and push the engine back by a cycle.
  typedef enum logic [1:0] {
    E_IDLE  = 2'd0,
    E_DATA  = 2'd1,
    E_WRITE = 2'd2
  } ecnt_state_e;

  ecnt_state_e                  es_r;
  logic        [NUM_BPORTS-1:0] owner_r;
  logic        [    CELL_W-1:0] id_r;
  logic        [    ECNT_W-1:0] value_r;
  logic        [    ECNT_W-1:0] ram_q;
  logic        [    ECNT_W-1:0] dec;
  logic                         rd;
  logic                         wr;
  logic        [    CELL_W-1:0] pick_id;

  zt_qm_rr #(
      .N(NUM_BPORTS)
  ) u_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   ((es_r == E_IDLE) && !i_set),
      .i_req  (i_req),
      .o_gnt  (o_gnt)
  );

  always_comb begin
    pick_id = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (o_gnt[p]) begin
        pick_id = pick_id | i_id[p];
      end
    end
    dec = ram_q - ECNT_W'(1);
    rd  = |o_gnt;
    wr  = !i_set && (((es_r == E_DATA) && (ram_q != ECNT_W'(1))) || (es_r == E_WRITE));
  end

  zt_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH(ECNT_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_set || rd || wr),
      .i_we   (i_set || wr),
      .i_addr (i_set ? i_set_id : (rd ? pick_id : id_r)),
      .i_wdata(i_set ? ECNT_W'($countones(i_set_mask)) : ((es_r == E_DATA) ? dec : value_r)),
      .i_wmask({ECNT_W{1'b1}}),
      .o_rdata(ram_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      es_r    <= E_IDLE;
      owner_r <= '0;
      id_r    <= '0;
      value_r <= '0;
      o_done  <= '0;
      o_last  <= 1'b0;
    end else begin
      o_done <= '0;
      o_last <= 1'b0;
      case (es_r)
        E_IDLE: begin
          if (rd) begin
            es_r    <= E_DATA;
            owner_r <= o_gnt;
            id_r    <= pick_id;
          end
        end
        E_DATA: begin
          value_r <= dec;
          if (ram_q == ECNT_W'(1)) begin
            es_r   <= E_IDLE;
            o_done <= owner_r;
            o_last <= 1'b1;
          end else if (wr) begin
            es_r   <= E_IDLE;
            o_done <= owner_r;
          end else begin
            es_r <= E_WRITE;
          end
        end
        E_WRITE: begin
          if (wr) begin
            es_r   <= E_IDLE;
            o_done <= owner_r;
          end
        end
        default: begin
          es_r <= E_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_count_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (es_r == E_DATA) |-> (ram_q != '0));

  a_set_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set |-> ($countones(i_set_mask) > 1));
`endif

endmodule
