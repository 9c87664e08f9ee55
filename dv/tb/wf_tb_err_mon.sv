// AXI error stop monitor
`timescale 1ns / 1ps

module wf_tb_err_mon (
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic          psel,
    input logic          penable,
    input logic          pwrite,
    input logic   [11:0] paddr,
    input logic   [31:0] pwdata,
    input logic   [ 3:0] pstrb,
    input logic   [31:0] prdata,
    input logic          pready,
    input logic          pslverr,
    input logic   [31:0] awaddr,
    input logic   [ 7:0] awlen,
    input logic          awvalid,
    input logic          awready,
    input logic   [ 1:0] bresp,
    input logic          bvalid,
    input logic          bready,
    input logic   [31:0] araddr,
    input logic   [ 7:0] arlen,
    input logic          arvalid,
    input logic          arready,
    input logic   [ 1:0] rresp,
    input logic          rlast,
    input logic          rvalid,
    input logic          rready
);

  `include "wf_regs.vh"
  `include "wf_tb_desc.svh"

  localparam logic [7:0] RecordLen = 8'd3;
  localparam logic [31:0] RecordOffset = 32'h20;
  localparam int DescriptorWords = 4;
  localparam int NoLayer = -1;

  // A descriptor is read only while fewer earlier layers than this wait for their record's OKAY
  localparam int WindowLayers = 8;

  // Match quality of a burst against a layer's regions
  localparam int MatchNone = 0;
  localparam int MatchOverlap = 1;
  localparam int MatchRectangle = 2;
  localparam int MatchExact = 3;

  // One pushed layer and the regions it reads and writes, in 8-byte words
  typedef struct {
    int          push;
    int          index;
    longint      pushed;
    logic [31:0] desc;
    bit          fetched;
    bit          retired;
    bit          has_input;
    bit          has_output;
    longint      in_base;
    longint      in_pitch;
    longint      in_rows;
    longint      in_span;
    longint      w_base;
    longint      w_words;
    longint      out_base;
    longint      out_pitch;
    longint      out_rows;
    longint      out_cols;
    longint      out_pix;
    longint      out_wpp;
    longint      record_presented;
    bit          record_answered;
    logic [1:0]  record_resp;
    longint      record_okay;
  } layer_t;

  typedef struct {
    int     serial;
    bit     record;
    longint presented;
  } burst_t;

  typedef struct {
    int     serial;
    longint cycle;
  } fault_t;

  layer_t layers[$];
  int first_serial = 0;
  int pushes = 0;
  logic [31:0] job_addr = 0;
  burst_t rd_q[$];
  burst_t wr_q[$];
  fault_t faults[$];
  bit abort_seen = 0;

  // Presentation of the burst on each address channel
  bit ar_waiting = 0;
  bit aw_waiting = 0;
  longint ar_since = 0;
  longint aw_since = 0;

  // Tallies
  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;
  longint read_bursts = 0;
  longint write_bursts = 0;
  longint error_responses = 0;
  int violations = 0;
  int drains = 0;
  longint descriptor_reads = 0;
  int most_waiting = 0;
  int window_violations = 0;

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") begin
      first_error = $sformatf("error monitor at cycle %0d: %s", cycle, text);
      first_cycle = cycle;
    end
    $display("[%0d] wf_tb_err_mon: ERROR %s", cycle, text);
  endfunction

  function automatic longint ceil_div(input longint value, input longint divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Decode the regions of a descriptor by the derived sizes of the specification
  function automatic layer_t decode(input logic [31:0] desc, input int push, input int index);
    layer_t layer;
    logic [63:0] words[DescriptorWords];
    longint groups, chunks;
    desc_fields_t f;
    for (int k = 0; k < DescriptorWords; k++) words[k] = tb_top.u_mem.read_word(desc + 32'(8 * k));
    f = desc_fields(words[0], words[1], words[3]);

    layer.push = push;
    layer.index = index;
    layer.pushed = cycle;
    layer.desc = desc;
    layer.fetched = 0;
    layer.retired = 0;
    layer.record_presented = -1;
    layer.record_answered = 0;
    layer.record_resp = 0;
    layer.record_okay = -1;

    // Input map, read unless it comes from the scratchpad
    layer.has_input = !f.casin;
    layer.in_base = longint'(words[2][31:0]) >> 3;
    layer.in_pitch = longint'(f.lpitch[11:0]);
    layer.in_rows = f.in_h;
    layer.in_span = f.in_w * ceil_div(f.in_c, f.act16 ? 4 : 8);
    // Take a single row, or a pitch the check rejects, as packed rows
    if (f.in_h == 1 || layer.in_pitch < layer.in_span) layer.in_pitch = layer.in_span;

    // Weights
    groups = ceil_div(f.out_c, 8);
    chunks = (f.dw ? 1 : ceil_div(f.in_c, 16)) * f.kh * f.kw;
    layer.w_base = longint'(words[2][63:32]) >> 3;
    if (f.dw) layer.w_words = groups * (8 + (f.wgt16 ? 2 : 1) * f.kh * f.kw);
    else layer.w_words = groups * (8 + chunks * (f.wgt16 ? 32 : 16));

    // Output map, written unless it stays in the scratchpad
    layer.has_output = !f.casout;
    layer.out_base = longint'(words[3][31:0]) >> 3;
    layer.out_pitch = longint'(f.lpitch[23:12]);
    layer.out_pix = longint'(f.lpitch[31:24]);
    layer.out_rows = f.pool ? f.out_h >> 1 : f.out_h;
    layer.out_cols = f.pool ? f.out_w >> 1 : f.out_w;
    layer.out_wpp = ceil_div(f.out_c, f.out16 ? 4 : 8);
    if (layer.out_pix == 0 || layer.out_pitch == 0) layer.has_output = 0;
    return layer;
  endfunction

  function automatic string name(input int serial);
    layer_t layer;
    if (serial < first_serial || serial - first_serial >= layers.size()) return "no layer";
    layer = layers[serial-first_serial];
    return $sformatf(
        "layer %0d of push %0d (descriptor %08h)", layer.index, layer.push, layer.desc
    );
  endfunction

  // Grade a word range against a region of rows, each row a span of words in a pitch
  function automatic int grade_rows(input longint lo, input longint words, input longint base,
                                    input longint rows, input longint pitch, input longint span);
    longint hi;
    bit contained;
    hi = lo + words;
    if (rows <= 0 || span <= 0 || pitch <= 0) return MatchNone;
    if (hi <= base || lo >= base + rows * pitch) return MatchNone;
    if (lo < base || hi > base + rows * pitch) return MatchOverlap;
    contained = 1;
    for (longint word = lo; word < hi; word++) begin
      if ((word - base) % pitch >= span) contained = 0;
    end
    return contained ? MatchExact : MatchRectangle;
  endfunction

  // Grade a write range against the stored pixels of a layer
  function automatic int grade_output(input layer_t layer, input longint lo, input longint words);
    int grade;
    longint width;
    if (!layer.has_output) return MatchNone;
    width = layer.out_cols * layer.out_pix;
    grade = grade_rows(lo, words, layer.out_base, layer.out_rows, layer.out_pitch, width);
    if (grade != MatchExact) return grade;
    for (longint word = lo; word < lo + words; word++) begin
      if ((word - layer.out_base) % layer.out_pitch % layer.out_pix >= layer.out_wpp)
        return MatchRectangle;
    end
    return MatchExact;
  endfunction

  function automatic int grade_read(input layer_t layer, input longint lo, input longint words);
    int grade;
    grade = MatchNone;
    if (layer.has_input)
      grade = grade_rows(lo, words, layer.in_base, layer.in_rows, layer.in_pitch, layer.in_span);
    if (grade != MatchExact)
      grade = max_grade(
          grade, grade_rows(lo, words, layer.w_base, 1, layer.w_words, layer.w_words)
      );
    return grade;
  endfunction

  function automatic int max_grade(input int first, input int second);
    return first > second ? first : second;
  endfunction

  // Find the oldest live layer whose regions hold a data burst best
  function automatic int owner(input bit write, input logic [31:0] addr, input logic [7:0] len);
    int best = MatchNone;
    int serial = NoLayer;
    longint lo = longint'(addr) >> 3;
    longint words = longint'(len) + 1;
    foreach (layers[i]) begin
      int grade;
      if (!layers[i].fetched || layers[i].retired) continue;
      grade = write ? grade_output(layers[i], lo, words) : grade_read(layers[i], lo, words);
      if (grade > best) begin
        best   = grade;
        serial = first_serial + i;
      end
    end
    return serial;
  endfunction

  // Take a descriptor read for the oldest layer not fetched yet, else for a live layer
  function automatic int fetch(input logic [31:0] addr);
    foreach (layers[i]) begin
      if (layers[i].desc == addr && !layers[i].fetched) begin
        layers[i].fetched = 1;
        return first_serial + i;
      end
    end
    foreach (layers[i]) begin
      if (layers[i].desc == addr && !layers[i].retired) return first_serial + i;
    end
    return NoLayer;
  endfunction

  // Take a status record write for the oldest live layer of its descriptor
  function automatic int record_owner(input logic [31:0] addr, input longint presented);
    foreach (layers[i]) begin
      if (layers[i].fetched && !layers[i].retired && layers[i].desc + RecordOffset == addr) begin
        layers[i].retired = 1;
        layers[i].record_presented = presented;
        return first_serial + i;
      end
    end
    return NoLayer;
  endfunction

  // Flag a burst of the failing layer or a later one presented after an error response
  function automatic void check_burst(input string channel, input logic [31:0] addr,
                                      input logic [7:0] len, input int serial,
                                      input longint presented);
    if (serial == NoLayer) return;
    foreach (faults[i]) begin
      if (serial >= faults[i].serial && presented > faults[i].cycle) begin
        violations++;
        report($sformatf(
               "%s burst at %08h len %0d of %s presented at cycle %0d, after the error response at cycle %0d to %s",
               channel,
               addr,
               len,
               name(
                   serial
               ),
               presented,
               faults[i].cycle,
               name(
                   faults[i].serial
               )
               ));
        return;
      end
    end
  endfunction

  // Count the earlier fetched layers whose record had no OKAY response before a descriptor
  // read was presented. Descriptors are read in layer order, so a layer never fetched belongs
  // to a refused push and is left out.
  function automatic void check_window(input logic [31:0] addr, input int serial,
                                       input longint presented);
    int waiting = 0;
    int oldest = NoLayer;
    for (int i = 0; i < serial - first_serial; i++) begin
      if (layers[i].fetched && (layers[i].record_okay < 0 || layers[i].record_okay >= presented))
      begin
        waiting++;
        if (oldest == NoLayer) oldest = first_serial + i;
      end
    end
    descriptor_reads++;
    if (waiting > most_waiting) most_waiting = waiting;
    if (waiting >= WindowLayers) begin
      window_violations++;
      report($sformatf(
             "descriptor read at %08h of %s presented at cycle %0d with %0d earlier layers waiting for the OKAY response of their status record, the oldest %s",
             addr,
             name(
                 serial
             ),
             presented,
             waiting,
             name(
                 oldest
             )
             ));
    end
  endfunction

  // Note an error response. Only an error of an earlier layer moves the failing point.
  function automatic void fault(input string channel, input int serial);
    error_responses++;
    if (serial < first_serial) return;
    if (faults.size() != 0 && serial >= faults[$].serial) return;
    faults.push_back('{serial, cycle});
    tb_top.u_script.note($sformatf("error monitor: %s error response to %s", channel, name(serial)
                         ));
  endfunction

  // Check the records of layers after the failing one against the record rule
  function automatic void judge_records();
    fault_t last;
    if (faults.size() == 0) return;
    last = faults[$];
    for (int i = last.serial - first_serial + 1; i < layers.size(); i++) begin
      string where;
      where = name(first_serial + i);
      if (layers[i].record_presented < 0) begin
        tb_top.u_jobs.check_record(layers[i].desc, 0, layers[i].pushed, where);
      end else if (layers[i].record_presented <= last.cycle) begin
        if (!layers[i].record_answered || layers[i].record_resp != 2'b00)
          report($sformatf(
                 "status record of %s, addressed at cycle %0d before the error response, has %s",
                 where,
                 layers[i].record_presented,
                 layers[i].record_answered ? "an error response" : "no response"
                 ));
        tb_top.u_jobs.check_record(layers[i].desc, 1, layers[i].pushed, where);
      end
    end
  endfunction

  // Forget every layer once the drain has ended or at reset
  function automatic void clear(input bit drained);
    if (drained && faults.size() != 0) begin
      judge_records();
      drains++;
    end
    first_serial += layers.size();
    layers.delete();
    faults.delete();
    abort_seen = 0;
  endfunction

  function automatic string summary();
    return $sformatf(
        "%0d read and %0d write bursts attributed, %0d error responses, %0d drains, %0d bursts after an error response, %0d descriptor reads with at most %0d earlier layers waiting for their record, %0d of them with %0d or more",
        read_bursts,
        write_bursts,
        error_responses,
        drains,
        violations,
        descriptor_reads,
        most_waiting,
        window_violations,
        WindowLayers
    );
  endfunction

  always @(negedge rst_n) begin
    clear(0);
    rd_q.delete();
    wr_q.delete();
    pushes = 0;
    job_addr = 0;
    ar_waiting = 0;
    aw_waiting = 0;
  end

  wire apb_done = psel && penable && pready && !pslverr;

  always @(posedge clk) begin
    if (rst_n) begin
      // Open one layer per descriptor of every pushed job
      if (apb_done && pwrite && paddr == REG_JOB_ADDR) begin
        for (int b = 0; b < 4; b++) if (pstrb[b]) job_addr[b*8+:8] = pwdata[b*8+:8];
        job_addr[5:0] = 0;
      end
      if (apb_done && pwrite && paddr == REG_JOB_PUSH && pstrb[0] && pwdata[7:0] != 0) begin
        for (int i = 0; i < int'(pwdata[7:0]); i++) begin
          layers.push_back(decode(job_addr + 32'(i) * 64, pushes, i));
        end
        pushes++;
      end
      if (apb_done && pwrite && paddr == REG_CTRL && pstrb[0] && pwdata[CTRL_ABORT_BIT])
        abort_seen = 1;

      // Address requests, judged from the cycle they were first presented
      if (arvalid && arready) begin
        burst_t burst;
        burst.presented = ar_waiting ? ar_since : cycle;
        burst.record = 0;
        burst.serial = fetch(araddr);
        if (burst.serial != NoLayer) check_window(araddr, burst.serial, burst.presented);
        else burst.serial = owner(0, araddr, arlen);
        if (burst.serial == NoLayer)
          report($sformatf("read burst at %08h len %0d belongs to no pushed layer", araddr, arlen));
        check_burst("AR", araddr, arlen, burst.serial, burst.presented);
        rd_q.push_back(burst);
        read_bursts++;
      end
      if (awvalid && awready) begin
        burst_t burst;
        burst.presented = aw_waiting ? aw_since : cycle;
        burst.record = awlen == RecordLen;
        burst.serial = burst.record ? record_owner(awaddr, burst.presented) : NoLayer;
        if (burst.serial == NoLayer) begin
          burst.record = 0;
          burst.serial = owner(1, awaddr, awlen);
        end
        if (burst.serial == NoLayer)
          report($sformatf("write burst at %08h len %0d belongs to no pushed layer", awaddr, awlen
                 ));
        check_burst("AW", awaddr, awlen, burst.serial, burst.presented);
        wr_q.push_back(burst);
        write_bursts++;
      end

      // Responses, in order on one ID
      if (rvalid && rready && rd_q.size() != 0) begin
        if (rresp != 2'b00) fault("read", rd_q[0].serial);
        if (rlast) void'(rd_q.pop_front());
      end
      if (bvalid && bready && wr_q.size() != 0) begin
        burst_t head;
        head = wr_q.pop_front();
        if (head.record && head.serial >= first_serial) begin
          layers[head.serial-first_serial].record_answered = 1;
          layers[head.serial-first_serial].record_resp = bresp;
          if (bresp == 2'b00) layers[head.serial-first_serial].record_okay = cycle;
        end
        if (bresp != 2'b00) fault("write", head.serial);
      end

      // End the episode when software sees or clears ERROR or ABORT after the drain
      if (apb_done && !pwrite && paddr == REG_IRQ_STATUS &&
          (prdata[IRQ_ERROR_BIT] || prdata[IRQ_ABORT_DONE_BIT]))
        clear(1);
      else if (apb_done && pwrite && paddr == REG_IRQ_STATUS && pstrb[0] &&
               (pwdata[IRQ_ERROR_BIT] || pwdata[IRQ_ABORT_DONE_BIT]) &&
               (faults.size() != 0 || abort_seen))
        clear(1);
    end

    // Track when the pending request on each address channel went up
    if (!rst_n || !arvalid || arready) ar_waiting <= 0;
    else if (!ar_waiting) begin
      ar_waiting <= 1;
      ar_since   <= cycle;
    end
    if (!rst_n || !awvalid || awready) aw_waiting <= 0;
    else if (!aw_waiting) begin
      aw_waiting <= 1;
      aw_since   <= cycle;
    end
  end

endmodule
