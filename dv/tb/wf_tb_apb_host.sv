// APB4 host model
`timescale 1ns / 1ps

module wf_tb_apb_host (
    input  logic          clk,
    input  longint        cycle,
    output logic          psel,
    output logic          penable,
    output logic          pwrite,
    output logic   [11:0] paddr,
    output logic   [31:0] pwdata,
    output logic   [ 3:0] pstrb,
    output logic   [ 2:0] pprot,
    input  logic   [31:0] prdata,
    input  logic          pready,
    input  logic          pslverr
);

  localparam int StallLimit = 2000;
  localparam int PollTag = -1;

  typedef struct {
    int          tag;
    logic        write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } request_t;

  typedef struct {
    logic [31:0] data;
    logic        slverr;
    int          waits;
    longint      done_cycle;
  } result_t;

  request_t pending[$];
  result_t results[int];
  int next_tag = 0;

  // Background reads of one register whenever no access is queued
  bit poll = 0;
  logic [11:0] poll_addr = 12'h0;
  longint polls = 0;

  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;

  typedef enum logic [1:0] {
    Idle,
    Setup,
    Access
  } phase_t;

  phase_t phase = Idle;
  request_t current;
  int waits;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
  end

  // Run the APB phases; the host is outside the block's reset domain. A read drives new
  // PWDATA in every cycle, which APB4 allows, so that the checkers see it move.
  always @(posedge clk) begin
    case (phase)
      Idle, Access: begin
        if (phase == Access) begin
          if (pready) begin
            if (current.tag == PollTag) polls++;
            else results[current.tag] = '{prdata, pslverr, waits, cycle};
            psel <= 0;
            penable <= 0;
            phase = Idle;
          end else begin
            if (!current.write) pwdata <= $urandom;
            waits++;
            if (waits == StallLimit) begin
              error_count++;
              first_error = $sformatf("APB at cycle %0d: PREADY low for %0d cycles at %03h", cycle,
                                      waits, current.addr);
              first_cycle = cycle;
              $display("[%0d] wf_tb_apb_host: ERROR %s", cycle, first_error);
            end
          end
        end
        if (phase == Idle && pending.size() == 0 && poll)
          pending.push_back('{PollTag, 1'b0, poll_addr, 32'h0, 4'h0});
        if (phase == Idle && pending.size() != 0) begin
          current = pending.pop_front();
          psel <= 1;
          penable <= 0;
          pwrite <= current.write;
          paddr <= current.addr;
          pwdata <= current.write ? current.data : $urandom;
          pstrb <= current.write ? current.strb : 4'h0;
          pprot <= 3'($urandom);
          waits = 0;
          phase = Setup;
        end
      end
      Setup: begin
        if (!current.write) pwdata <= $urandom;
        penable <= 1;
        phase = Access;
      end
      default: phase = Idle;
    endcase
  end

  function automatic bit idle();
    return phase == Idle && pending.size() == 0;
  endfunction

  // Queue an access; the setup phase starts at the next clock edge
  function automatic int post(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb);
    int tag;
    tag = next_tag++;
    pending.push_back('{tag, write, addr, data, strb});
    return tag;
  endfunction

  task automatic collect(input int tag, output result_t result);
    while (!results.exists(tag)) @(posedge clk);
    result = results[tag];
    results.delete(tag);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic slverr);
    result_t result;
    collect(post(1, addr, data, strb), result);
    slverr = result.slverr;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    result_t result;
    collect(post(0, addr, 32'h0, 4'h0), result);
    data   = result.data;
    slverr = result.slverr;
  endtask

  // Collect a read posted earlier, with the wait states it took
  task automatic finish_read(input int tag, output logic [31:0] data, output logic slverr,
                             output int wait_states);
    result_t result;
    collect(tag, result);
    data = result.data;
    slverr = result.slverr;
    wait_states = result.waits;
  endtask

  // Collect an access posted earlier, with the cycle of the edge that completed it
  task automatic finish_timed(input int tag, output logic [31:0] data, output logic slverr,
                              output longint done_cycle);
    result_t result;
    collect(tag, result);
    data = result.data;
    slverr = result.slverr;
    done_cycle = result.done_cycle;
  endtask

endmodule
