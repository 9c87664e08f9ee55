// Radar case script interpreter and end-of-case checks
`timescale 1ns / 1ps

module wf_rdr_tb_script (
    input  logic   clk,
    input  longint cycle,
    input  logic   irq,
    output logic   rst_n,
    output logic   bus_rst_n
);

  `include "wf_rdr_regs.vh"
  `include "wf_rdr_desc.vh"

  localparam int ClockPs = 12500;
  localparam int StartResetCycles = 5;
  localparam int SettleCycles = 4;

  typedef struct {
    logic [31:0] addr;
    logic [63:0] data[$];
    logic [63:0] mask[$];
  } region_t;

  typedef struct {
    logic [31:0] addr;
    int words;
  } span_t;

  typedef struct {
    logic [31:0] addr;
    longint frame;
    longint cycles[4];
  } status_t;

  string case_dir = ".";
  int seed = 1;
  logic [31:0] rng;
  int fail_count = 0;
  string first_failure = "";
  longint first_cycle = 0;
  bit finished = 0;
  string current_line = "";

  // Expected results
  region_t regions[$];
  span_t once_spans[$];
  span_t never_spans[$];
  status_t statuses[$];

  // Read armed for the next reset release
  bit release_read = 0;
  logic [11:0] release_addr;
  logic [31:0] release_expected;
  logic [31:0] release_mask;

  // Frames pushed over APB
  logic [31:0] frame_addr = 0;
  logic [31:0] pushed[$];

  // Start high and fall after 1 ns, so the asynchronous reset sees a real edge
  initial begin
    rst_n = 1;
    bus_rst_n = 1;
    #1ns;
    rst_n = 0;
    bus_rst_n = 0;
  end

  function automatic logic [31:0] rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void note(input string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  function automatic void error(input string text);
    fail_count++;
    if (first_failure == "") begin
      first_failure = text;
      first_cycle   = cycle;
    end
    note({"ERROR ", text});
  endfunction

  // Split a line into words, dropping any comment
  function automatic void split(input string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == "#") break;
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word != "") words.push_back(word);
  endfunction

  function automatic string chomp(input string line);
    int length = line.len();
    while (length != 0 && (line[length-1] == "\n" || line[length-1] == "\r")) length--;
    return line.substr(0, length - 1);
  endfunction

  function automatic logic [63:0] hex(input string text);
    logic [63:0] value = 0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X"))
      text = text.substr(2, text.len() - 1);
    if ($sscanf(text, "%h", value) != 1) error($sformatf("bad hex number '%s'", text));
    return value;
  endfunction

  function automatic longint dec(input string text);
    longint value = 0;
    if ($sscanf(text, "%d", value) != 1) error($sformatf("bad decimal number '%s'", text));
    return value;
  endfunction

  // Read expect.txt and hand the once and never words to the memory model
  function automatic void load_expect(input string path);
    int fd;
    string line;
    string words[$];
    int number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(line, fd) != 0) begin
      number++;
      split(line, words);
      if (words.size() == 0) continue;
      case (words[0])
        "region": begin
          region_t region;
          int count;
          if (words.size() < 3) begin
            error($sformatf("expect line %0d: region needs ADDR NWORDS", number));
            continue;
          end
          region.addr = hex(words[1]);
          count = int'(dec(words[2]));
          while (region.data.size() < count) begin
            if ($fgets(line, fd) == 0) begin
              error($sformatf("expect: region at %08h ends after %0d of %0d words", region.addr,
                              region.data.size(), count));
              break;
            end
            number++;
            split(line, words);
            if (words.size() == 0) continue;
            region.data.push_back(hex(words[0]));
            region.mask.push_back(words.size() > 1 ? hex(words[1]) : 64'hFFFF_FFFF_FFFF_FFFF);
          end
          regions.push_back(region);
        end
        "once", "never": begin
          span_t span;
          if (words.size() < 3) begin
            error($sformatf("expect line %0d: %s needs ADDR NWORDS", number, words[0]));
            continue;
          end
          span.addr  = hex(words[1]);
          span.words = int'(dec(words[2]));
          if (words[0] == "once") once_spans.push_back(span);
          else never_spans.push_back(span);
          tb_rdr_top.u_mem.watch(words[0] == "once", span.addr, span.words);
        end
        "status": begin
          status_t status;
          if (words.size() < 7) begin
            error($sformatf("expect line %0d: status needs ADDR FRAME and four cycle counts",
                            number));
            continue;
          end
          status.addr  = hex(words[1]);
          status.frame = dec(words[2]);
          for (int i = 0; i < 4; i++) status.cycles[i] = dec(words[3+i]);
          statuses.push_back(status);
        end
        default: error($sformatf("expect line %0d: unknown line '%s'", number, chomp(line)));
      endcase
    end
    $fclose(fd);
    note($sformatf("expect: %0d regions, %0d once, %0d never, %0d status records", regions.size(),
                   once_spans.size(), never_spans.size(), statuses.size()));
  endfunction

  // Compare the final memory with the regions
  function automatic void check_regions();
    longint checked = 0;
    longint wrong = 0;
    foreach (regions[r]) begin
      foreach (regions[r].data[i]) begin
        logic [31:0] addr;
        logic [63:0] seen;
        addr = regions[r].addr + 32'(i) * 8;
        seen = tb_rdr_top.u_mem.peek(addr);
        checked++;
        if (((seen ^ regions[r].data[i]) & regions[r].mask[i]) != 0) begin
          wrong++;
          error($sformatf("%08h: expected %016h mask %016h, seen %016h", addr, regions[r].data[i],
                          regions[r].mask[i], seen));
        end
      end
    end
    note($sformatf("REGIONS words=%0d mismatched=%0d", checked, wrong));
  endfunction

  function automatic void check_write_log();
    longint wrong = 0;
    foreach (once_spans[s]) begin
      for (int i = 0; i < once_spans[s].words; i++) begin
        logic [31:0] addr;
        int count;
        addr  = once_spans[s].addr + 32'(i) * 8;
        count = tb_rdr_top.u_mem.stored_count(addr);
        if (count != 1) begin
          wrong++;
          error($sformatf("%08h: written %0d times, expected once", addr, count));
        end
      end
    end
    foreach (never_spans[s]) begin
      for (int i = 0; i < never_spans[s].words; i++) begin
        logic [31:0] addr;
        int count;
        addr  = never_spans[s].addr + 32'(i) * 8;
        count = tb_rdr_top.u_mem.touched_count(addr);
        if (count != 0) begin
          wrong++;
          error($sformatf("%08h: touched by %0d write bursts, expected none", addr, count));
        end
      end
    end
    note($sformatf("WRITE_LOG once=%0d never=%0d mismatched=%0d", once_spans.size(),
                   never_spans.size(), wrong));
  endfunction

  // Find the last pushed descriptor whose status record goes to an address
  function automatic bit find_descriptor(input logic [31:0] stat_addr, output logic [31:0] desc);
    bit found = 0;
    foreach (pushed[i]) begin
      logic [63:0] word;
      word = tb_rdr_top.u_mem.peek(pushed[i] + 32'(RDR_W_STAT_ADDR * 4));
      if (word[63:32] == stat_addr) begin
        desc  = pushed[i];
        found = 1;
      end
    end
    return found;
  endfunction

  function automatic logic [31:0] desc_word(input logic [31:0] desc, input int index);
    logic [63:0] word;
    word = tb_rdr_top.u_mem.peek(desc + 32'(index * 4));
    return index % 2 == 1 ? word[63:32] : word[31:0];
  endfunction

  // Check each status record and print its cycles beside the model's
  function automatic void check_statuses();
    foreach (statuses[s]) begin
      logic [31:0] field[8];
      logic [31:0] desc;
      string shape;
      for (int i = 0; i < 4; i++) begin
        logic [63:0] word;
        logic [31:0] addr;
        addr = statuses[s].addr + 32'(i) * 8;
        word = tb_rdr_top.u_mem.peek(addr);
        field[2*i] = word[31:0];
        field[2*i+1] = word[63:32];
        if (tb_rdr_top.u_mem.stored_count(addr) == 0)
          error($sformatf("%08h: status record word never written", addr));
      end
      if (field[0] != 32'(statuses[s].frame))
        error($sformatf("%08h: status FRAME expected %0d, seen %0d", statuses[s].addr,
                        statuses[s].frame, field[0]));
      if (field[3] != 0)
        error($sformatf("%08h: status CODE expected 0, seen %08h", statuses[s].addr + 12, field[3]));
      shape = "";
      if (find_descriptor(statuses[s].addr, desc)) begin
        logic [31:0] shape_word;
        logic [31:0] cfar_word;
        shape_word = desc_word(desc, RDR_W_SHAPE);
        cfar_word  = desc_word(desc, RDR_W_CFAR);
        shape = $sformatf(
            " n=%0d rb=%0d d=%0d c=%0d cplx=%0d na=%0d g=%0d t=%0d dir=%0d",
            1 << shape_word[RDR_SHAPE_LOG2N_LSB+:4],
            1 << shape_word[RDR_SHAPE_LOG2RB_LSB+:4],
            1 << shape_word[RDR_SHAPE_LOG2D_LSB+:4],
            shape_word[RDR_SHAPE_C_LSB+:RDR_SHAPE_C_W],
            shape_word[RDR_SHAPE_CPLX_BIT],
            1 << shape_word[RDR_SHAPE_LOG2NA_LSB+:RDR_SHAPE_LOG2NA_W],
            cfar_word[RDR_CFAR_G_LSB+:RDR_CFAR_G_W],
            2 << cfar_word[RDR_CFAR_TCODE_LSB+:2],
            cfar_word[RDR_CFAR_DIR_LSB+:2]
        );
      end
      note($sformatf(
           "STATUS frame=%0d cyc=%0d,%0d,%0d,%0d model=%0d,%0d,%0d,%0d found=%0d written=%0d sat=%0d%s",
           field[0],
           field[4],
           field[5],
           field[6],
           field[7],
           statuses[s].cycles[0],
           statuses[s].cycles[1],
           statuses[s].cycles[2],
           statuses[s].cycles[3],
           field[1][15:0],
           field[1][31:16],
           field[2],
           shape
           ));
    end
  endfunction

  function automatic void consider(input string text, input longint at, ref string earliest,
                                   ref longint earliest_cycle);
    if (text != "" && (earliest == "" || at < earliest_cycle)) begin
      earliest = text;
      earliest_cycle = at;
    end
  endfunction

  // Tally every error source and end the run with the earliest failure
  function automatic void finish_run(input string reason);
    int model_errors;
    int checker_errors;
    string earliest;
    longint earliest_cycle;
    if (finished) return;
    finished = 1;
    if (reason != "") error(reason);
    model_errors = tb_rdr_top.u_mem.error_count + tb_rdr_top.u_apb.error_count;
    checker_errors = tb_rdr_top.u_axi_chk.error_count + tb_rdr_top.u_port_chk.error_count;
    earliest = first_failure;
    earliest_cycle = first_failure != "" ? first_cycle : cycle;
    consider(tb_rdr_top.u_mem.first_error, tb_rdr_top.u_mem.first_cycle, earliest, earliest_cycle);
    consider(tb_rdr_top.u_apb.first_error, tb_rdr_top.u_apb.first_cycle, earliest, earliest_cycle);
    consider(tb_rdr_top.u_axi_chk.first_error, tb_rdr_top.u_axi_chk.first_cycle, earliest,
             earliest_cycle);
    consider(tb_rdr_top.u_port_chk.first_error, tb_rdr_top.u_port_chk.first_cycle, earliest,
             earliest_cycle);
    note($sformatf(
         "AXI: %0d read bursts (%0d beats, %0d SLVERR), %0d write bursts (%0d beats, %0d SLVERR), %0d dropped by reset",
         tb_rdr_top.u_mem.rd_bursts,
         tb_rdr_top.u_mem.rd_beats,
         tb_rdr_top.u_mem.rd_err_sent,
         tb_rdr_top.u_mem.wr_bursts,
         tb_rdr_top.u_mem.wr_beats,
         tb_rdr_top.u_mem.wr_err_sent,
         tb_rdr_top.u_mem.dropped
         ));
    note({"outstanding at the memory: ", tb_rdr_top.u_mem.outstanding()});
    note($sformatf("chirp ticks sent %0d, front end jobs still running %0d, irq checked %0d times",
                   tb_rdr_top.u_frontend.ticks_sent, tb_rdr_top.u_frontend.jobs_running,
                   tb_rdr_top.u_port_chk.irq_checks));
    note($sformatf(
         "errors: script %0d, models %0d, checkers %0d", fail_count, model_errors, checker_errors));
    if (fail_count == 0 && model_errors == 0 && checker_errors == 0) note("TEST PASSED");
    else note({"TEST FAILED: ", earliest});
    $finish;
  endfunction

  // Assert reset at a random point of the clock period. A live reset leaves the bus running, so
  // the memory keeps its transactions, which the abort and idle procedure must have retired.
  task automatic assert_reset(input longint hold_cycles, input bit live);
    @(posedge clk);
    #((1 + rand32() % (ClockPs - 1)) * 1ps);
    if (live && tb_rdr_top.u_mem.in_flight() != 0)
      error($sformatf("live reset with %s", tb_rdr_top.u_mem.outstanding()));
    rst_n = 0;
    if (!live) bus_rst_n = 0;
    if (live) note($sformatf("live reset asserted for %0d cycles", hold_cycles));
    else note($sformatf("reset asserted for %0d cycles", hold_cycles));
    repeat (hold_cycles) @(posedge clk);
  endtask

  task automatic release_reset();
    @(posedge clk);
    #((1 + rand32() % (ClockPs - 1)) * 1ps);
    rst_n = 1;
    bus_rst_n = 1;
    note("reset released");
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    tb_rdr_top.u_apb.write(addr, data, 4'hF, slverr);
    if (addr == RDR_REG_FRAME_ADDR && !slverr) frame_addr = {data[31:3], 3'b000};
    if (addr == RDR_REG_FRAME_PUSH && !slverr) pushed.push_back(frame_addr);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    tb_rdr_top.u_apb.read(addr, data, slverr);
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      error($sformatf("APB %03h: expected %08h mask %08h, seen %08h", addr, expected, mask, data));
    else note($sformatf("APB %03h = %08h", addr, data));
  endtask

  task automatic poll(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      input longint limit);
    longint start = cycle;
    logic [31:0] data;
    forever begin
      apb_read(addr, data);
      if ((data & mask) === (value & mask)) break;
      if (cycle - start >= limit) begin
        error($sformatf("APB %03h: poll for %08h mask %08h expired after %0d cycles, seen %08h",
                        addr, value, mask, limit, data));
        return;
      end
    end
    note($sformatf("APB %03h = %08h after %0d cycles", addr, data, cycle - start));
  endtask

  task automatic wait_irq(input longint limit);
    longint waited = 0;
    while (irq !== 1'b1) begin
      if (waited == limit) begin
        error($sformatf("wait_irq expired after %0d cycles", limit));
        return;
      end
      @(posedge clk);
      waited++;
    end
    note($sformatf("irq high after %0d cycles", waited));
  endtask

  // Present a read in the cycle in which reset releases and check that it is held
  task automatic release_with_read(input logic [11:0] addr, input logic [31:0] expected,
                                   input logic [31:0] mask);
    int tag;
    int wait_states;
    logic [31:0] data;
    logic slverr;
    @(posedge clk);
    tag = tb_rdr_top.u_apb.post(0, addr, 32'h0, 4'h0);
    wait (tb_rdr_top.u_apb.psel === 1'b1);
    #((1 + rand32() % (ClockPs - 100)) * 1ps);
    rst_n = 1;
    bus_rst_n = 1;
    note("reset released with an APB read in its setup phase");
    tb_rdr_top.u_apb.finish_read(tag, data, slverr, wait_states);
    if (wait_states < 1)
      error($sformatf("APB %03h at reset release completed without wait states", addr));
    if (slverr !== 1'b0) error($sformatf("APB %03h at reset release got PSLVERR", addr));
    if ((data & mask) !== (expected & mask))
      error($sformatf("APB %03h at reset release: expected %08h mask %08h, seen %08h", addr,
                      expected, mask, data));
    else note($sformatf("APB %03h = %08h at reset release after %0d wait states", addr, data,
                        wait_states));
  endtask

  function automatic int arguments(input string command);
    case (command)
      "end": return 0;
      "wait_irq", "wait", "reset": return 1;
      "write", "ticks", "axi_err": return 2;
      "read", "axi_err_addr", "apb_at_reset_release": return 3;
      "poll": return 4;
      "frontend": return 7;
      default: return -1;
    endcase
  endfunction

  // Run one script line
  task automatic execute(input int number, input string line);
    string words[$];
    string command;
    split(line, words);
    if (words.size() == 0) return;
    command = words[0];
    current_line = $sformatf("line %0d: %s", number, line);
    note(current_line);

    if (arguments(command) < 0) begin
      error($sformatf("line %0d: unknown command '%s'", number, command));
      return;
    end
    if (words.size() - 1 < arguments(command)) begin
      error($sformatf("line %0d: '%s' needs %0d arguments", number, command, arguments(command)));
      return;
    end

    case (command)
      "write": apb_write(12'(hex(words[1])), 32'(hex(words[2])));
      "read": check_read(12'(hex(words[1])), 32'(hex(words[2])), 32'(hex(words[3])));
      "poll": poll(12'(hex(words[1])), 32'(hex(words[2])), 32'(hex(words[3])), dec(words[4]));
      "wait_irq": wait_irq(dec(words[1]));
      "wait": repeat (dec(words[1])) @(posedge clk);
      "frontend":
      tb_rdr_top.u_frontend.start_frame(32'(hex(words[1])), 32'(hex(words[2])),
                                        32'(hex(words[3])), int'(dec(words[4])),
                                        int'(dec(words[5])), int'(dec(words[6])),
                                        int'(dec(words[7])));
      "ticks": tb_rdr_top.u_frontend.start_ticks(int'(dec(words[1])), int'(dec(words[2])));
      "axi_err", "axi_err_addr": begin
        bit write;
        if (words[1] != "rd" && words[1] != "wr") begin
          error($sformatf("line %0d: '%s' takes rd or wr", number, command));
          return;
        end
        write = words[1] == "wr";
        if (command == "axi_err") tb_rdr_top.u_mem.arm_nth(write, int'(dec(words[2])));
        else tb_rdr_top.u_mem.arm_range(write, 32'(hex(words[2])), 32'(hex(words[3])));
      end
      "reset": begin
        bit live;
        live = words.size() > 2 && words[2] == "live";
        if (words.size() > 2 && !live) begin
          error($sformatf("line %0d: reset takes CYCLES and an optional 'live'", number));
          return;
        end
        assert_reset(dec(words[1]), live);
        if (release_read) begin
          release_read = 0;
          release_with_read(release_addr, release_expected, release_mask);
        end else begin
          release_reset();
        end
      end
      "apb_at_reset_release": begin
        release_read = 1;
        release_addr = 12'(hex(words[1]));
        release_expected = 32'(hex(words[2]));
        release_mask = 32'(hex(words[3]));
      end
      default: ;
    endcase
  endtask

  // Read the case, run it and check the results
  initial begin
    int fd;
    string line;
    string lines[$];
    string first_words[$];
    int words_loaded;

    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("seed=%d", seed));
    rng = 32'h9E37_79B9 ^ seed;
    if (rng == 0) rng = 1;
    begin
      int latency;
      int ready_pct;
      latency   = 40;
      ready_pct = 80;
      void'($value$plusargs("axi_latency=%d", latency));
      void'($value$plusargs("axi_ready=%d", ready_pct));
      tb_rdr_top.u_mem.configure(latency, ready_pct, seed);
      note($sformatf("case %s, seed %0d, AXI latency %0d, ready %0d%%", case_dir, seed, latency,
                     ready_pct));
    end

    words_loaded = tb_rdr_top.u_mem.load_image({case_dir, "/mem.hex"});
    note($sformatf("mem.hex: %0d words", words_loaded));
    load_expect({case_dir, "/expect.txt"});
    fd = $fopen({case_dir, "/script.txt"}, "r");
    if (fd == 0) finish_run({"cannot open ", case_dir, "/script.txt"});
    while ($fgets(line, fd) != 0) lines.push_back(chomp(line));
    $fclose(fd);

    // Leave the power-on reset
    repeat (StartResetCycles) @(posedge clk);
    release_reset();
    repeat (SettleCycles) @(posedge clk);

    foreach (lines[i]) begin
      execute(i + 1, lines[i]);
      split(lines[i], first_words);
      if (first_words.size() != 0 && first_words[0] == "end") break;
    end
    current_line = "end of case";

    // Check irq once more against IRQ_STATUS, then the memory
    begin
      logic [31:0] status;
      apb_read(RDR_REG_IRQ_STATUS, status);
    end
    if (release_read) error("apb_at_reset_release without a reset after it");
    if (tb_rdr_top.u_mem.armed_errors() != 0)
      error($sformatf("%0d AXI error injections never used", tb_rdr_top.u_mem.armed_errors()));
    check_regions();
    check_write_log();
    check_statuses();
    finish_run("");
  end

endmodule
