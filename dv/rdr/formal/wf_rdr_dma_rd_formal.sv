// DMA read engine proof harness

module wf_rdr_dma_rd_formal (
    input wire        clk,
    input wire        cmd_try,
    input wire [31:0] cmd_addr,
    input wire [ 7:0] cmd_beats,
    input wire [ 1:0] cmd_dest,
    input wire        win_ready,
    input wire        ar_ready,
    input wire        r_try
);

  localparam integer QUEUE = 16;
  localparam [2:0] COMMANDS = 3'd6;

  // Start in reset, then run without flush or clear
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  wire rst_n = !formal_init;

  // Hold a command until it is taken. Addresses are beat aligned and every command reads at
  // least one beat, as the sequencer's are. Commands are kept to six of at most 40 beats in
  // the low 16 KiB, which still crosses page boundaries, so the solver finishes.
  reg cmd_valid;
  reg [2:0] cmd_count;
  reg [31:0] cmd_addr_held;
  reg [7:0] cmd_beats_held;
  reg [1:0] cmd_dest_held;
  wire dma_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd_count <= 3'd0;
    end else if (!cmd_valid || dma_rd_ready) begin
      cmd_valid <= cmd_try && (cmd_count != COMMANDS);
      if (cmd_try && (cmd_count != COMMANDS)) cmd_count <= cmd_count + 3'd1;
    end
    if (!cmd_valid || dma_rd_ready) begin
      cmd_addr_held  <= {18'd0, cmd_addr[13:3], 3'd0};
      cmd_beats_held <= cmd_beats;
      cmd_dest_held  <= cmd_dest;
    end
  end

  always @(*) begin
    assume (cmd_beats != 8'd0 && cmd_beats <= 8'd40);
    assume (cmd_dest != 2'd3);
  end

  // AXI read slave: bursts answered in order, every beat carrying its number in the low byte
  wire [31:0] araddr;
  wire [7:0] arlen;
  wire arvalid;
  wire rready;
  reg [3:0] slave_len[0:QUEUE-1];
  reg [3:0] slave_wr;
  reg [3:0] slave_rd;
  reg [4:0] slave_count;
  reg [3:0] slave_beat;
  reg [7:0] beats_sent;
  wire ar_fire = arvalid && ar_ready;
  wire rvalid = r_try && (slave_count != 5'd0);
  wire rlast = (slave_beat == slave_len[slave_rd]);
  wire r_fire = rvalid && rready;
  wire [63:0] rdata = {56'd0, beats_sent};

  always @(posedge clk) begin
    if (!rst_n) begin
      slave_wr    <= 4'd0;
      slave_rd    <= 4'd0;
      slave_count <= 5'd0;
      slave_beat  <= 4'd0;
      beats_sent  <= 8'd0;
    end else begin
      if (ar_fire) begin
        slave_len[slave_wr] <= arlen[3:0];
        slave_wr <= slave_wr + 4'd1;
      end
      if (r_fire) begin
        beats_sent <= beats_sent + 8'd1;
        slave_beat <= rlast ? 4'd0 : slave_beat + 4'd1;
        if (rlast) slave_rd <= slave_rd + 4'd1;
      end
      slave_count <= slave_count + ar_fire - (r_fire && rlast);
    end
  end

  wire dma_rd_data_valid;
  wire [63:0] dma_rd_data;
  wire [1:0] dma_rd_data_dest;
  wire dma_rd_data_last;
  wire dma_rd_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  wf_rdr_dma_rd u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_clear        (1'b0),
      .seq_dma_flush    (1'b0),
      .seq_rd_valid     (cmd_valid),
      .dma_rd_ready     (dma_rd_ready),
      .seq_rd_addr      (cmd_addr_held),
      .seq_rd_beats     (cmd_beats_held),
      .seq_rd_dest      (cmd_dest_held),
      .dma_rd_data_valid(dma_rd_data_valid),
      .dma_rd_data      (dma_rd_data),
      .dma_rd_data_dest (dma_rd_data_dest),
      .dma_rd_data_last (dma_rd_data_last),
      .seq_rd_data_ready(1'b1),
      .win_rd_data_ready(win_ready),
      .dma_rd_err       (),
      .dma_rd_err_dest  (),
      .dma_rd_idle      (dma_rd_idle),
      .araddr           (araddr),
      .arlen            (arlen),
      .arvalid          (arvalid),
      .arready          (ar_ready),
      .rdata            (rdata),
      .rresp            (2'b00),
      .rlast            (rlast),
      .rvalid           (rvalid),
      .rready           (rready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wf_rdr_dma_rd_props u_props (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_fire         (cmd_valid && dma_rd_ready),
      .cmd_addr         (cmd_addr_held),
      .cmd_beats        (cmd_beats_held),
      .cmd_dest         (cmd_dest_held),
      .araddr           (araddr),
      .arlen            (arlen),
      .arvalid          (arvalid),
      .arready          (ar_ready),
      .rdata            (rdata),
      .rvalid           (rvalid),
      .rready           (rready),
      .rlast            (rlast),
      .buf_room         (u_dut.buf_wr_ready),
      .deliver_fire     (dma_rd_data_valid && (dma_rd_data_dest == 2'd0 || win_ready)),
      .deliver_data     (dma_rd_data),
      .deliver_dest     (dma_rd_data_dest),
      .deliver_last     (dma_rd_data_last),
      .dma_rd_idle      (dma_rd_idle)
  );

endmodule
