// Slot token proof harness

module wf_cmd_tok_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       clr,
    input wire       issue_en,
    input wire [1:0] issue_slot,
    input wire       issue_producer,
    input wire       issue_consumer,
    input wire [3:0] engine_go,
    input wire [3:0] engine_done,
    input wire       wgt_fill_go,
    input wire       wgt_fill_done,
    input wire       wgt_read_go,
    input wire       wgt_read_done
);

  localparam integer SLOTS = 4;
  localparam integer TICKET_W = 3;
  localparam integer ENGINES = 4;
  localparam integer AGE_W = 5;

  // Longest wait with the gate open and longest write or read, in cycles
  localparam integer LAZY_MAX = 1;
  localparam integer BUSY_MAX = 2;

  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] WAIT = 2'd1;
  localparam [1:0] BUSY = 2'd2;

  // Engines 0 and 1 are producers (DMA load, post), 2 and 3 consumers (operand fetch, DMA store)
  reg   [ENGINES-1:0][         1:0] engine_state;
  reg   [ENGINES-1:0][         1:0] engine_slot;
  reg   [ENGINES-1:0][TICKET_W-1:0] engine_ticket;
  reg   [ENGINES-1:0][         1:0] engine_lazy;
  reg   [ENGINES-1:0][         1:0] engine_busy;
  reg   [ENGINES-1:0][   AGE_W-1:0] engine_age;
  reg   [  SLOTS-1:0][TICKET_W-1:0] issue_next;
  logic [ENGINES-1:0]               engine_gate;
  logic [ENGINES-1:0]               engine_start;
  logic [ENGINES-1:0]               engine_finish;

  reg                               wgt_fill_busy;
  reg                               wgt_fill_slot;
  reg                               wgt_read_busy;
  reg                               wgt_read_slot;

  wire  [       11:0]               tok_act_use;
  wire  [        3:0]               tok_act_full;
  wire  [        1:0]               tok_wgt_full;
  logic [        3:0]               dma_act_fill;
  logic [        3:0]               post_act_fill;
  logic [        3:0]               opf_act_release;
  logic [        3:0]               dma_act_release;
  logic [        1:0]               dma_wgt_fill;
  logic [        1:0]               opf_wgt_release;

  // Start in reset
  reg                               formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  always @(*) if (formal_init) assume (!rst_n);

  wf_cmd_tok u_tok (
      .clk            (clk),
      .rst_n          (rst_n),
      .clr            (clr),
      .dma_act_fill   (dma_act_fill),
      .post_act_fill  (post_act_fill),
      .opf_act_release(opf_act_release),
      .dma_act_release(dma_act_release),
      .dma_wgt_fill   (dma_wgt_fill),
      .opf_wgt_release(opf_wgt_release),
      .tok_act_use    (tok_act_use),
      .tok_act_full   (tok_act_full),
      .tok_wgt_full   (tok_wgt_full)
  );

  // Decode the gates and pulses of the activation engines
  wire issue_ok = issue_en && engine_state[issue_producer] == IDLE
                  && engine_state[2+issue_consumer] == IDLE;

  always @(*) begin
    for (int e = 0; e < ENGINES; e++) begin
      engine_gate[e] = engine_state[e] == WAIT
          && tok_act_use[engine_slot[e]*TICKET_W+:TICKET_W] == engine_ticket[e]
          && tok_act_full[engine_slot[e]] == (e >= 2);
      engine_start[e] = engine_gate[e] && (engine_go[e] || engine_lazy[e] == LAZY_MAX);
      engine_finish[e] = engine_state[e] == BUSY && (engine_done[e] || engine_busy[e] == BUSY_MAX - 1);
    end
    for (int s = 0; s < SLOTS; s++) begin
      dma_act_fill[s]    = engine_finish[0] && engine_slot[0] == s;
      post_act_fill[s]   = engine_finish[1] && engine_slot[1] == s;
      opf_act_release[s] = engine_finish[2] && engine_slot[2] == s;
      dma_act_release[s] = engine_finish[3] && engine_slot[3] == s;
    end
  end

  // Issue tickets and step the activation engines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state <= '0;
      engine_age   <= '0;
      issue_next   <= '0;
    end else if (clr) begin
      engine_state <= '0;
      engine_age   <= '0;
      issue_next   <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (engine_state[e] != IDLE && engine_age[e] != {AGE_W{1'b1}})
          engine_age[e] <= engine_age[e] + 1'b1;
        if (engine_start[e]) begin
          engine_state[e] <= BUSY;
          engine_busy[e]  <= 2'd0;
        end else if (engine_gate[e]) begin
          engine_lazy[e] <= engine_lazy[e] + 1'b1;
        end
        if (engine_state[e] == BUSY) begin
          if (engine_finish[e]) engine_state[e] <= IDLE;
          else engine_busy[e] <= engine_busy[e] + 1'b1;
        end
      end
      if (issue_ok) begin
        issue_next[issue_slot]          <= issue_next[issue_slot] + 1'b1;
        engine_state[issue_producer]    <= WAIT;
        engine_slot[issue_producer]     <= issue_slot;
        engine_ticket[issue_producer]   <= issue_next[issue_slot];
        engine_lazy[issue_producer]     <= 2'd0;
        engine_age[issue_producer]      <= '0;
        engine_state[2+issue_consumer]  <= WAIT;
        engine_slot[2+issue_consumer]   <= issue_slot;
        engine_ticket[2+issue_consumer] <= issue_next[issue_slot];
        engine_lazy[2+issue_consumer]   <= 2'd0;
        engine_age[2+issue_consumer]    <= '0;
      end
    end
  end

  // Step the weight ring engines
  always @(*) begin
    for (int w = 0; w < 2; w++) begin
      dma_wgt_fill[w]    = wgt_fill_busy && wgt_fill_done && wgt_fill_slot == w;
      opf_wgt_release[w] = wgt_read_busy && wgt_read_done && wgt_read_slot == w;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_fill_busy <= 1'b0;
      wgt_fill_slot <= 1'b0;
      wgt_read_busy <= 1'b0;
      wgt_read_slot <= 1'b0;
    end else if (clr) begin
      wgt_fill_busy <= 1'b0;
      wgt_fill_slot <= 1'b0;
      wgt_read_busy <= 1'b0;
      wgt_read_slot <= 1'b0;
    end else begin
      if (!wgt_fill_busy && wgt_fill_go && !tok_wgt_full[wgt_fill_slot]) wgt_fill_busy <= 1'b1;
      if (wgt_fill_busy && wgt_fill_done) begin
        wgt_fill_busy <= 1'b0;
        wgt_fill_slot <= !wgt_fill_slot;
      end
      if (!wgt_read_busy && wgt_read_go && tok_wgt_full[wgt_read_slot]) wgt_read_busy <= 1'b1;
      if (wgt_read_busy && wgt_read_done) begin
        wgt_read_busy <= 1'b0;
        wgt_read_slot <= !wgt_read_slot;
      end
    end
  end

  wf_cmd_tok_props #(
      .SLOTS   (SLOTS),
      .TICKET_W(TICKET_W),
      .ENGINES (ENGINES),
      .AGE_W   (AGE_W)
  ) u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .clr            (clr),
      .tok_act_use    (tok_act_use),
      .tok_act_full   (tok_act_full),
      .tok_wgt_full   (tok_wgt_full),
      .dma_act_fill   (dma_act_fill),
      .post_act_fill  (post_act_fill),
      .opf_act_release(opf_act_release),
      .dma_act_release(dma_act_release),
      .dma_wgt_fill   (dma_wgt_fill),
      .opf_wgt_release(opf_wgt_release),
      .engine_state   (engine_state),
      .engine_slot    (engine_slot),
      .engine_ticket  (engine_ticket),
      .engine_age     (engine_age),
      .engine_gate    (engine_gate),
      .engine_start   (engine_start),
      .engine_finish  (engine_finish),
      .wgt_fill_busy  (wgt_fill_busy),
      .wgt_fill_slot  (wgt_fill_slot),
      .wgt_read_busy  (wgt_read_busy),
      .wgt_read_slot  (wgt_read_slot)
  );

  // Tie the engines to the reference counts for induction
  logic [SLOTS-1:0][TICKET_W-1:0] formal_outstanding;
  logic [SLOTS-1:0][TICKET_W-1:0] formal_consumers;

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) begin
      formal_outstanding[s] = issue_next[s] - u_props.props_released[s];
      formal_consumers[s]   = '0;
      for (int c = 2; c < ENGINES; c++)
      if (engine_state[c] != IDLE && engine_slot[c] == s)
        formal_consumers[s] = formal_consumers[s] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clr) begin

      // Check one open use per busy consumer
      for (int s = 0; s < SLOTS; s++) begin
        assert (formal_outstanding[s] == formal_consumers[s]);
        assert (!tok_act_full[s] || formal_outstanding[s] != 0);
      end

      // Check the weight pointers against the flags
      if (wgt_fill_slot != wgt_read_slot)
        assert (tok_wgt_full[wgt_read_slot] && !tok_wgt_full[wgt_fill_slot]);
        else assert (tok_wgt_full[0] == tok_wgt_full[1]);
      assert (!wgt_fill_busy || !tok_wgt_full[wgt_fill_slot]);
      assert (!wgt_read_busy || tok_wgt_full[wgt_read_slot]);

      for (int e = 0; e < ENGINES; e++) begin
        automatic
        logic [TICKET_W-1:0]
        ahead = engine_ticket[e] - u_props.props_released[engine_slot[e]];
        automatic
        logic [TICKET_W-1:0]
        filled = u_props.props_filled[engine_slot[e]] - u_props.props_released[engine_slot[e]];

        // Check the engine counters
        assert (engine_state[e] <= BUSY);
        if (engine_state[e] == WAIT)
          assert (engine_lazy[e] <= LAZY_MAX && (engine_lazy[e] == 0 || engine_gate[e]));
        if (engine_state[e] == BUSY) assert (engine_busy[e] < BUSY_MAX);

        // Check each ticket belongs to an open use
        if (engine_state[e] != IDLE) begin
          assert (ahead < formal_outstanding[engine_slot[e]]);
          if (e < 2) assert (ahead != 0 || filled == 0);
          if (engine_state[e] == BUSY) assert (ahead == 0 && filled == (e >= 2));
        end
        for (int f = 0; f < ENGINES; f++)
        if (f != e && (e < 2) == (f < 2) && engine_state[e] != IDLE && engine_state[f] != IDLE
              && engine_slot[e] == engine_slot[f])
          assert (engine_ticket[e] != engine_ticket[f]);

        // Check every producer has its consumer and every unfilled use its producer
        if (e < 2 && engine_state[e] != IDLE)
          assert ((engine_state[2] != IDLE && engine_slot[2] == engine_slot[e]
                   && engine_ticket[2] == engine_ticket[e])
                  || (engine_state[3] != IDLE && engine_slot[3] == engine_slot[e]
                   && engine_ticket[3] == engine_ticket[e]));
        if (e >= 2 && engine_state[e] != IDLE && !(ahead == 0 && filled == 1))
          assert ((engine_state[0] != IDLE && engine_slot[0] == engine_slot[e]
                   && engine_ticket[0] == engine_ticket[e])
                  || (engine_state[1] != IDLE && engine_slot[1] == engine_slot[e]
                   && engine_ticket[1] == engine_ticket[e]));
      end
    end
  end

endmodule
