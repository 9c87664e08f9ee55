// Slot token properties

module wf_cmd_tok_props #(
    parameter integer SLOTS    = 4,
    parameter integer TICKET_W = 3,
    parameter integer ENGINES  = 4,
    parameter integer AGE_W    = 5
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    clr,
    input wire [SLOTS*TICKET_W-1:0]               tok_act_use,
    input wire [         SLOTS-1:0]               tok_act_full,
    input wire [               1:0]               tok_wgt_full,
    input wire [         SLOTS-1:0]               dma_act_fill,
    input wire [         SLOTS-1:0]               post_act_fill,
    input wire [         SLOTS-1:0]               opf_act_release,
    input wire [         SLOTS-1:0]               dma_act_release,
    input wire [               1:0]               dma_wgt_fill,
    input wire [               1:0]               opf_wgt_release,
    input wire [       ENGINES-1:0][         1:0] engine_state,
    input wire [       ENGINES-1:0][         1:0] engine_slot,
    input wire [       ENGINES-1:0][TICKET_W-1:0] engine_ticket,
    input wire [       ENGINES-1:0][   AGE_W-1:0] engine_age,
    input wire [       ENGINES-1:0]               engine_gate,
    input wire [       ENGINES-1:0]               engine_start,
    input wire [       ENGINES-1:0]               engine_finish,
    input wire                                    wgt_fill_busy,
    input wire                                    wgt_fill_slot,
    input wire                                    wgt_read_busy,
    input wire                                    wgt_read_slot
);

  // Cycles from the issue of a use to its release, with two producers, two consumers and
  // engines that start within 1 cycle of their gate opening and work for at most 2
  localparam integer USE_BOUND = 15;

  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] BUSY = 2'd2;

  reg   [SLOTS-1:0][TICKET_W-1:0] props_filled;
  reg   [SLOTS-1:0][TICKET_W-1:0] props_released;

  logic [SLOTS-1:0][TICKET_W-1:0] props_held;
  wire  [SLOTS-1:0]               props_fill = dma_act_fill | post_act_fill;
  wire  [SLOTS-1:0]               props_release = opf_act_release | dma_act_release;

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) props_held[s] = props_filled[s] - props_released[s];
  end

  // Count fills and releases per slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      props_filled   <= '0;
      props_released <= '0;
    end else if (clr) begin
      props_filled   <= '0;
      props_released <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (props_fill[s]) props_filled[s] <= props_filled[s] + 1'b1;
        if (props_release[s]) props_released[s] <= props_released[s] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clr) begin

      // Check the token state against the counts
      for (int s = 0; s < SLOTS; s++) begin
        assert (tok_act_use[s*TICKET_W+:TICKET_W] == props_released[s]);
        assert (tok_act_full[s] == (props_filled[s] != props_released[s]));
        assert (props_held[s] <= 1);
      end

      // Check fill and release against the flags
      assert ((props_fill & tok_act_full) == '0);
      assert ((props_release & ~tok_act_full) == '0);
      assert ((dma_act_fill & post_act_fill) == '0);
      assert ((opf_act_release & dma_act_release) == '0);
      assert ((dma_wgt_fill & tok_wgt_full) == 2'b00);
      assert ((opf_wgt_release & ~tok_wgt_full) == 2'b00);

      for (int e = 0; e < ENGINES; e++) begin
        automatic logic [TICKET_W-1:0] filled = props_filled[engine_slot[e]];
        automatic logic [TICKET_W-1:0] released = props_released[engine_slot[e]];

        // Check uses start and end in ticket order
        if (engine_start[e] || engine_finish[e]) begin
          assert (engine_ticket[e] == released);
          if (e < 2)
            assert (filled == released);
            else assert (filled == released + 1'b1);
        end

        // Check exclusive ownership
        for (int f = 0; f < ENGINES; f++) begin
          if (f != e && engine_state[e] == BUSY && engine_slot[e] == engine_slot[f]) begin
            if (e < 2 && f < 2) assert (engine_state[f] != BUSY);
            if (e < 2 && f >= 2) assert (engine_state[f] != BUSY && !engine_gate[f]);
            if (e >= 2 && f >= 2) assert (engine_state[f] != BUSY);
          end
        end

`ifdef TOK_PROGRESS
        // Check every use completes in time
        if (engine_state[e] != IDLE) assert (engine_age[e] < USE_BOUND);
`endif
      end

      // Check the weight ring
      assert (!(wgt_fill_busy && wgt_read_busy && wgt_fill_slot == wgt_read_slot));
    end
  end

endmodule
