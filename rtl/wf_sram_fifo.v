// Synchronous FIFO on a two-port SRAM

module wf_sram_fifo #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 64
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clr,
    input  wire                   wr_valid,
    output wire                   wr_ready,
    input  wire [      WIDTH-1:0] wr_data,
    output wire                   rd_valid,
    input  wire                   rd_ready,
    output wire [      WIDTH-1:0] rd_data,
    output wire [$clog2(DEPTH):0] level
);

  // The SRAM holds the body of the queue and four flop slots hold the head. Every entry
  // takes the next slot when it leaves the SRAM read or, while the SRAM part is empty,
  // straight from the write port, so the slots fill in order of allocation but not of
  // time. A read takes three cycles to reach its slot, and four slots keep one pop per
  // cycle.
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer HEAD_DEPTH = 4;
  localparam integer HEAD_PTR_W = 2;
  localparam [PTR_W:0] FULL_LEVEL = DEPTH[PTR_W:0];
  localparam [HEAD_PTR_W:0] HEAD_FULL = HEAD_DEPTH[HEAD_PTR_W:0];

  integer slot;

  reg [PTR_W:0] fifo_level;
  reg [PTR_W:0] ram_wr_ptr;
  reg [PTR_W:0] ram_rd_ptr;
  reg ram_rd_s1;
  reg ram_rd_s2;
  reg [HEAD_PTR_W-1:0] ram_slot_s1;
  reg [HEAD_PTR_W-1:0] ram_slot_s2;
  reg [WIDTH-1:0] ram_data_s2;
  wire [WIDTH-1:0] ram_dout;
  reg [WIDTH-1:0] head_mem[0:HEAD_DEPTH-1];
  reg [HEAD_DEPTH-1:0] head_full;
  reg [HEAD_PTR_W:0] head_alloc_ptr;
  reg [HEAD_PTR_W:0] head_rd_ptr;

  wire [HEAD_PTR_W:0] head_owed = head_alloc_ptr - head_rd_ptr;
  wire [HEAD_PTR_W-1:0] head_alloc_slot = head_alloc_ptr[HEAD_PTR_W-1:0];
  wire [HEAD_PTR_W-1:0] head_rd_slot = head_rd_ptr[HEAD_PTR_W-1:0];
  wire ram_empty = (ram_wr_ptr == ram_rd_ptr);

  wire fifo_push = wr_valid && wr_ready;
  wire fifo_pop = rd_valid && rd_ready;

  // Bypass the SRAM while it holds nothing older
  wire head_bypass = fifo_push && ram_empty && ((head_owed != HEAD_FULL) || fifo_pop);
  wire ram_write = fifo_push && !head_bypass;
  wire ram_read = !ram_empty && (head_owed != HEAD_FULL);

  assign level    = fifo_level;
  assign wr_ready = (fifo_level != FULL_LEVEL);
  assign rd_valid = head_full[head_rd_slot];
  assign rd_data  = head_mem[head_rd_slot];

  // Count entries and advance pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_level     <= {(PTR_W + 1) {1'b0}};
      ram_wr_ptr     <= {(PTR_W + 1) {1'b0}};
      ram_rd_ptr     <= {(PTR_W + 1) {1'b0}};
      ram_rd_s1      <= 1'b0;
      ram_rd_s2      <= 1'b0;
      ram_slot_s1    <= {HEAD_PTR_W{1'b0}};
      ram_slot_s2    <= {HEAD_PTR_W{1'b0}};
      head_full      <= {HEAD_DEPTH{1'b0}};
      head_alloc_ptr <= {(HEAD_PTR_W + 1) {1'b0}};
      head_rd_ptr    <= {(HEAD_PTR_W + 1) {1'b0}};
    end else if (clr) begin
      fifo_level     <= {(PTR_W + 1) {1'b0}};
      ram_wr_ptr     <= {(PTR_W + 1) {1'b0}};
      ram_rd_ptr     <= {(PTR_W + 1) {1'b0}};
      ram_rd_s1      <= 1'b0;
      ram_rd_s2      <= 1'b0;
      head_full      <= {HEAD_DEPTH{1'b0}};
      head_alloc_ptr <= {(HEAD_PTR_W + 1) {1'b0}};
      head_rd_ptr    <= {(HEAD_PTR_W + 1) {1'b0}};
    end else begin
      if (fifo_push && !fifo_pop) fifo_level <= fifo_level + 1'b1;
      else if (!fifo_push && fifo_pop) fifo_level <= fifo_level - 1'b1;

      if (ram_write) ram_wr_ptr <= ram_wr_ptr + 1'b1;
      if (ram_read) ram_rd_ptr <= ram_rd_ptr + 1'b1;
      ram_rd_s1 <= ram_read;
      ram_rd_s2 <= ram_rd_s1;
      if (ram_read) ram_slot_s1 <= head_alloc_slot;
      ram_slot_s2 <= ram_slot_s1;

      if (ram_read || head_bypass) head_alloc_ptr <= head_alloc_ptr + 1'b1;
      if (fifo_pop) head_rd_ptr <= head_rd_ptr + 1'b1;

      // Clear the popped slot; a bypass into the same slot wins
      for (slot = 0; slot < HEAD_DEPTH; slot = slot + 1) begin
        if ((head_bypass && head_alloc_slot == slot[HEAD_PTR_W-1:0]) ||
            (ram_rd_s2 && ram_slot_s2 == slot[HEAD_PTR_W-1:0])) begin
          head_full[slot] <= 1'b1;
        end else if (fifo_pop && head_rd_slot == slot[HEAD_PTR_W-1:0]) begin
          head_full[slot] <= 1'b0;
        end
      end
    end
  end

  // Store the queue body
  wf_sram_dp #(
      .DEPTH (DEPTH),
      .ADDR_W(PTR_W),
      .WIDTH (WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(ram_wr_ptr[PTR_W-1:0]),
      .wr_data(wr_data),
      .rd_en  (ram_read),
      .rd_addr(ram_rd_ptr[PTR_W-1:0]),
      .rd_data(ram_dout)
  );

  // Register SRAM read data before any logic, because it arrives late in the cycle
  always @(posedge clk) begin
    ram_data_s2 <= ram_dout;
  end

  // Fill head slots; storage needs no reset because the full flags guard it
  always @(posedge clk) begin
    for (slot = 0; slot < HEAD_DEPTH; slot = slot + 1) begin
      if (head_bypass && head_alloc_slot == slot[HEAD_PTR_W-1:0]) begin
        head_mem[slot] <= wr_data;
      end else if (ram_rd_s2 && ram_slot_s2 == slot[HEAD_PTR_W-1:0]) begin
        head_mem[slot] <= ram_data_s2;
      end
    end
  end

endmodule
