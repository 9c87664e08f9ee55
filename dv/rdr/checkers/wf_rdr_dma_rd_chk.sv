// Radar DMA read engine checker

module wf_rdr_dma_rd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_clear,
    input logic        seq_dma_flush,
    input logic        seq_rd_valid,
    input logic        dma_rd_ready,
    input logic [31:0] seq_rd_addr,
    input logic [ 7:0] seq_rd_beats,
    input logic [ 1:0] seq_rd_dest,
    input logic        dma_rd_data_valid,
    input logic [63:0] dma_rd_data,
    input logic [ 1:0] dma_rd_data_dest,
    input logic        dma_rd_data_last,
    input logic        seq_rd_data_ready,
    input logic        win_rd_data_ready,
    input logic        dma_rd_idle,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic        arvalid,
    input logic        arready,
    input logic [63:0] rdata,
    input logic        rlast,
    input logic        rvalid,
    input logic        rready,
    input logic        buf_wr_ready
);

  localparam logic [1:0] DEST_DESC = 2'd0;

  typedef struct packed {
    logic [31:0] addr;
    logic [7:0]  beats;
    logic [1:0]  dest;
  } command_t;

  // Note a reset since the last edge, because the gated clock may not tick while rst_n is low
  logic rst_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_seen <= 1'b1;
    else rst_seen <= 1'b0;
  end

  wire accept = seq_rd_valid && dma_rd_ready;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;
  wire deliver = dma_rd_data_valid &&
      ((dma_rd_data_dest == DEST_DESC) ? seq_rd_data_ready : win_rd_data_ready);
  wire drop = seq_clear || seq_dma_flush;

  // Follow commands to their bursts and their delivered beats. The tracking runs with
  // blocking updates and leaves copies of the queue heads for the assertions, which sample
  // them at the next edge like any other state.
  command_t issue_queue[$];
  command_t deliver_queue[$];
  logic [63:0] beat_queue[$];
  int issue_done;
  int deliver_done;
  int bursts;
  logic issue_have;
  logic [31:0] issue_addr;
  int issue_left;
  logic deliver_have;
  logic [1:0] deliver_dest;
  int deliver_left;
  logic beat_have;
  logic [63:0] beat_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_queue.delete();
      deliver_queue.delete();
      beat_queue.delete();
      issue_done = 0;
      deliver_done = 0;
      bursts = 0;
    end else begin
      bursts = bursts + int'(ar_fire) - int'(r_fire && rlast);
      if (drop) begin
        issue_queue.delete();
        deliver_queue.delete();
        beat_queue.delete();
        issue_done = 0;
        deliver_done = 0;
      end else begin
        if (ar_fire && issue_queue.size() != 0) begin
          issue_done += int'(arlen) + 1;
          if (issue_done >= int'(issue_queue[0].beats)) begin
            void'(issue_queue.pop_front());
            issue_done = 0;
          end
        end
        if (deliver && deliver_queue.size() != 0) begin
          deliver_done++;
          if (dma_rd_data_last) begin
            void'(deliver_queue.pop_front());
            deliver_done = 0;
          end
        end
        if (deliver && beat_queue.size() != 0) void'(beat_queue.pop_front());
        if (r_fire) beat_queue.push_back(rdata);
        if (accept) begin
          issue_queue.push_back({seq_rd_addr, seq_rd_beats, seq_rd_dest});
          deliver_queue.push_back({seq_rd_addr, seq_rd_beats, seq_rd_dest});
        end
      end
    end

    // Copy the heads
    issue_have = issue_queue.size() != 0;
    issue_addr = issue_have ? issue_queue[0].addr + 32'(issue_done) * 8 : '0;
    issue_left = issue_have ? int'(issue_queue[0].beats) - issue_done : 0;
    deliver_have = deliver_queue.size() != 0;
    deliver_dest = deliver_have ? deliver_queue[0].dest : '0;
    deliver_left = deliver_have ? int'(deliver_queue[0].beats) - deliver_done : 0;
    beat_have = beat_queue.size() != 0;
    beat_head = beat_have ? beat_queue[0] : '0;
  end

  // Bursts of at most 16 beats inside one 4 KiB page
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) ar_fire |-> arlen <= 8'd15)
  else $error("wf_rdr_dma_rd_chk: AR of %0d beats", arlen + 1);

  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen)
      ar_fire |-> {1'b0, araddr[11:3]} + {2'b00, arlen} <= 10'd511)
  else $error("wf_rdr_dma_rd_chk: AR at %08h of %0d beats crosses 4 KiB", araddr, arlen + 1);

  // Bursts follow the commands, each starting where the last ended and none past its command
  a_burst_order :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      ar_fire |-> issue_have && araddr == issue_addr && int'(arlen) + 1 <= issue_left)
  else $error("wf_rdr_dma_rd_chk: AR at %08h len %0d, expected %08h with %0d beats left",
              araddr, arlen, issue_addr, issue_left);

  // At most 8 read bursts outstanding
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) bursts <= 8)
  else $error("wf_rdr_dma_rd_chk: %0d read bursts outstanding", bursts);

  // Every beat returned outside a flush has a place in the buffer
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) r_fire && !drop |-> buf_wr_ready)
  else $error("wf_rdr_dma_rd_chk: read beat with the buffer full");

  // Beats leave in arrival order, each once, with its command's destination and LAST on
  // exactly the command's final beat
  a_deliver_order :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      deliver |-> beat_have && dma_rd_data == beat_head)
  else $error("wf_rdr_dma_rd_chk: delivered %016h, expected %016h", dma_rd_data, beat_head);

  a_deliver_command :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      deliver |-> deliver_have && dma_rd_data_dest == deliver_dest &&
      dma_rd_data_last == (deliver_left == 1))
  else $error("wf_rdr_dma_rd_chk: beat dest %0d last %0d, expected dest %0d with %0d left",
              dma_rd_data_dest, dma_rd_data_last, deliver_dest, deliver_left);

  // Idle only once every accepted beat has been delivered
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      dma_rd_idle |-> !deliver_have && !beat_have)
  else $error("wf_rdr_dma_rd_chk: idle with beats still owed");

endmodule

bind wf_rdr_dma_rd wf_rdr_dma_rd_chk u_wf_rdr_dma_rd_chk (.*);
