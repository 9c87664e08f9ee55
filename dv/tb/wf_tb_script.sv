// Case script interpreter
`timescale 1ns / 1ps

module wf_tb_script (
    input  logic   clk,
    input  longint cycle,
    input  logic   irq,
    output logic   rst_n
);

  `include "wf_regs.vh"

  localparam int ClockPs = 12500;
  localparam int StartResetCycles = 5;
  localparam int AtResetCycles = 4;
  localparam int HeldCycles = 4;
  localparam int ReleaseEdges = 3;
  localparam int IdlePollCycles = 16;
  localparam int ReadWaitLimit = 200_000;

  string case_dir = ".";
  string out_dir = ".";
  int seed = 1;
  int axi_seed = 0;
  int log_fd = 0;
  int fail_count = 0;
  string first_failure = "";
  longint first_cycle = 0;
  bit finished = 0;
  bit pwr_off = 0;
  bit polls_held = 0;
  logic [31:0] rng;

  string lines[$];
  int line_numbers[$];

  // Start high and fall after 1 ns, so the asynchronous reset sees a real edge
  initial begin
    rst_n = 1;
    #1ns rst_n = 0;
  end

  function automatic logic [31:0] rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void note(input string text);
    $display("[%0d] %s", cycle, text);
    if (log_fd != 0) $fdisplay(log_fd, "[%0d] %s", cycle, text);
  endfunction

  function automatic void error(input string text);
    fail_count++;
    if (first_failure == "") begin
      first_failure = text;
      first_cycle   = cycle;
    end
    note({"ERROR ", text});
  endfunction

  // Split a line into whitespace-separated words, dropping any comment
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

  function automatic logic [31:0] hex(input string text);
    logic [31:0] value = 0;
    if ($sscanf(text, "%h", value) != 1) error($sformatf("bad hex number '%s'", text));
    return value;
  endfunction

  function automatic int dec(input string text);
    int value = 0;
    if ($sscanf(text, "%d", value) != 1) error($sformatf("bad decimal number '%s'", text));
    return value;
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
    if (!tb_top.u_jobs.all_seen()) tb_top.u_jobs.report(tb_top.u_jobs.summary());
    model_errors = tb_top.u_mem.error_count + tb_top.u_apb.error_count + tb_top.u_mon.error_count +
        tb_top.u_jobs.error_count + tb_top.u_err_mon.error_count;
    checker_errors = tb_top.u_dut.u_top_chk.error_count;
    if (reason != "") error(reason);
    earliest = first_failure;
    earliest_cycle = first_failure != "" ? first_cycle : cycle;
    consider(tb_top.u_dut.u_top_chk.first_error, tb_top.u_dut.u_top_chk.first_cycle, earliest,
             earliest_cycle);
    consider(tb_top.u_mem.first_error, tb_top.u_mem.first_cycle, earliest, earliest_cycle);
    consider(tb_top.u_apb.first_error, tb_top.u_apb.first_cycle, earliest, earliest_cycle);
    consider(tb_top.u_mon.first_error, tb_top.u_mon.first_cycle, earliest, earliest_cycle);
    consider(tb_top.u_jobs.first_error, tb_top.u_jobs.first_cycle, earliest, earliest_cycle);
    consider(tb_top.u_err_mon.first_error, tb_top.u_err_mon.first_cycle, earliest, earliest_cycle);
    note({"job check: ", tb_top.u_jobs.summary()});
    note({"error monitor: ", tb_top.u_err_mon.summary()});
    note($sformatf(
         "write bursts %0d, write beats %0d, read bursts %0d",
         tb_top.u_mon.write_bursts,
         tb_top.u_mon.write_beats,
         tb_top.u_mon.read_bursts
         ));
    note({"outstanding at the memory: ", tb_top.u_mem.outstanding()});
    note($sformatf(
         "errors: script %0d, models %0d, top checker %0d", fail_count, model_errors, checker_errors
         ));
    tb_top.u_mon.close();
    if (fail_count == 0 && model_errors == 0 && checker_errors == 0) begin
      note("TEST PASSED");
    end else begin
      note({"TEST FAILED: ", earliest});
    end
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
    $finish;
  endfunction

  // Stop the background register reads before a reset, so that no read is held across it
  task automatic pause_polls();
    tb_top.u_apb.poll = 0;
    while (!tb_top.u_apb.idle()) @(posedge clk);
  endtask

  function automatic void resume_polls();
    tb_top.u_apb.poll_addr = REG_JOBS_DONE;
    tb_top.u_apb.poll = 1;
  endfunction

  // Assert reset at a random point of the clock period
  task automatic assert_reset(input int hold_cycles);
    pause_polls();
    @(posedge clk);
    #((1 + rand32() % (ClockPs - 1)) * 1ps);
    rst_n = 0;
    note($sformatf("reset asserted for %0d cycles", hold_cycles));
    repeat (hold_cycles) @(posedge clk);
  endtask

  task automatic release_reset();
    @(posedge clk);
    #((1 + rand32() % (ClockPs - 1)) * 1ps);
    rst_n = 1;
    note("reset released");
    resume_polls();
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input logic expect_err);
    logic slverr;
    if (pwr_off && addr == REG_CTRL) data[CTRL_PWR_EN_BIT] = 1'b0;
    tb_top.u_apb.write(addr, data, strb, slverr);
    if (slverr !== expect_err)
      error($sformatf("APB write %03h got PSLVERR %b, expected %b", addr, slverr, expect_err));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input logic expect_err);
    logic slverr;
    tb_top.u_apb.read(addr, data, slverr);
    if (slverr !== expect_err)
      error($sformatf("APB read %03h got PSLVERR %b, expected %b", addr, slverr, expect_err));
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] data;
    apb_read(addr, data, 0);
    if ((data & mask) !== (expected & mask))
      error($sformatf(
            "APB read %03h = %08h, expected %08h under mask %08h", addr, data, expected, mask));
    else note($sformatf("APB read %03h = %08h", addr, data));
  endtask

  // Check a word of the memory model as software would read it now
  function automatic void check_memory(input logic [31:0] addr, input logic [63:0] expected,
                                       input logic [63:0] mask);
    logic [63:0] data;
    data = tb_top.u_mem.read_word(addr);
    if ((data & mask) !== (expected & mask))
      error($sformatf(
            "memory %08h = %016h, expected %016h under mask %016h", addr, data, expected, mask));
    else note($sformatf("memory %08h = %016h", addr, data));
  endfunction

  function automatic logic [63:0] hex64(input string text);
    logic [63:0] value = 0;
    if ($sscanf(text, "%h", value) != 1) error($sformatf("bad hex number '%s'", text));
    return value;
  endfunction

  // Present a read in the cycle in which reset releases and check that it is held
  task automatic read_at_reset(input logic [11:0] addr, input logic [31:0] expected,
                               input logic [31:0] mask);
    int tag;
    int wait_states;
    logic [31:0] data;
    logic slverr;
    if (rst_n) assert_reset(AtResetCycles);
    tag = tb_top.u_apb.post(0, addr, 32'h0, 4'h0);
    wait (tb_top.u_apb.psel === 1'b1);
    #((1 + rand32() % (ClockPs - 2)) * 1ps);
    rst_n = 1;
    note("reset released under an APB read");
    tb_top.u_apb.finish_read(tag, data, slverr, wait_states);
    if (wait_states < 1)
      error($sformatf("APB read %03h at reset release completed without wait states", addr));
    if (slverr !== 1'b0) error($sformatf("APB read %03h at reset release got PSLVERR", addr));
    if ((data & mask) !== (expected & mask))
      error($sformatf(
            "APB read %03h at reset release = %08h, expected %08h under mask %08h",
            addr,
            data,
            expected,
            mask
            ));
    else
      note($sformatf(
           "APB read %03h at reset release = %08h after %0d wait states", addr, data, wait_states));
    resume_polls();
  endtask

  // Start an access in reset and hold it in its access phase until reset releases. PREADY
  // rises on the third edge after rst_n, so the host takes the access on the fourth.
  task automatic access_held(input logic write, input logic [11:0] addr, input logic [31:0] data,
                             input logic [31:0] mask);
    string kind;
    int tag;
    longint released;
    longint done_cycle;
    int done_edge;
    logic [31:0] read_data;
    logic slverr;
    kind = write ? "write" : "read";
    if (rst_n) assert_reset(AtResetCycles);
    tag = tb_top.u_apb.post(write, addr, data, write ? 4'hF : 4'h0);
    wait (tb_top.u_apb.psel === 1'b1);
    repeat (HeldCycles) @(posedge clk);
    #((1 + rand32() % (ClockPs - 1)) * 1ps);
    rst_n = 1;
    released = cycle;
    note($sformatf("reset released under an APB %s held for %0d cycles", kind, HeldCycles));

    // Check the edge that completes the access and its response
    tb_top.u_apb.finish_timed(tag, read_data, slverr, done_cycle);
    done_edge = int'(done_cycle - released) + 1;
    if (done_edge != ReleaseEdges + 1)
      error($sformatf(
            "APB %s %03h held over reset completed on edge %0d after rst_n rose",
            kind,
            addr,
            done_edge
            ));
    if (slverr !== 1'b0) error($sformatf("APB %s %03h held over reset got PSLVERR", kind, addr));
    if (!write && (read_data & mask) !== (data & mask))
      error($sformatf(
            "APB read %03h held over reset = %08h, expected %08h under mask %08h",
            addr,
            read_data,
            data,
            mask
            ));
    else
      note($sformatf(
           "APB %s %03h held over reset = %08h, completed on edge %0d",
           kind,
           addr,
           write ? data : read_data,
           done_edge
           ));
    resume_polls();
  endtask

  task automatic wait_irq(input int limit);
    int waited = 0;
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

  task automatic wait_idle(input int limit);
    longint start = cycle;
    logic [31:0] status;
    forever begin
      apb_read(REG_STATUS, status, 0);
      if (!status[STATUS_BUSY_BIT] && !status[STATUS_DRAINING_BIT]) break;
      if (cycle - start >= limit) begin
        error($sformatf("wait_idle expired after %0d cycles, STATUS %08h", limit, status));
        return;
      end
      repeat (IdlePollCycles) @(posedge clk);
    end
    note($sformatf("idle after %0d cycles, STATUS %08h", cycle - start, status));
  endtask

  // Wait for the last beat of the next read burst at an address, then a number of cycles.
  // The background reads stay off until the next command has run, so that its access
  // starts at the next edge instead of behind a read.
  task automatic wait_read(input logic [31:0] addr, input int delay);
    longint seen = tb_top.u_mon.read_ends(addr);
    int waited = 0;
    pause_polls();
    polls_held = 1;
    while (tb_top.u_mon.read_ends(addr) == seen) begin
      if (waited == ReadWaitLimit) begin
        error($sformatf("wait_read %08h expired after %0d cycles", addr, waited));
        return;
      end
      @(posedge clk);
      waited++;
    end
    repeat (delay) @(posedge clk);
    note($sformatf("read at %08h ended %0d cycles ago", addr, delay));
  endtask

  // Give the argument count of a command, or -1 for an unknown one
  function automatic int arguments(input string command);
    case (command)
      "clear_err", "end": return 0;
      "mem", "wait_irq", "wait_idle", "cycles", "reset", "apb_rd_err", "dump": return 1;
      "wr_resp", "rd_err_burst", "wr_err_burst": return 1;
      "apb_wr", "apb_wr_err", "push", "rd_err", "wr_err", "wait_read": return 2;
      "axi", "apb_rd", "apb_at_reset", "mem_rd": return 3;
      "apb_held_wr": return 2;
      "apb_held_rd": return 3;
      "radar": return 4;
      default: return -1;
    endcase
  endfunction

  // Run one script line
  task automatic execute(input int line_number, input string line, output bit keep_reset);
    string words[$];
    string command;
    int count;
    keep_reset = 0;
    split(line, words);
    if (words.size() == 0) return;
    command = words[0];
    count   = words.size();
    note($sformatf("line %0d: %s", line_number, line));

    // Check the arguments before running anything
    if (arguments(command) < 0) begin
      error($sformatf("unknown command '%s' on line %0d", command, line_number));
      return;
    end
    if (count - 1 < arguments(command)) begin
      error($sformatf(
            "'%s' on line %0d needs %0d arguments", command, line_number, arguments(command)));
      return;
    end

    case (command)
      "mem": begin
        int loaded;
        loaded = tb_top.u_mem.load_image({case_dir, "/", words[1]});
        note($sformatf("loaded %0d words from %s", loaded, words[1]));
      end
      "axi": tb_top.u_mem.configure(dec(words[1]), dec(words[2]), dec(words[3]) ^ axi_seed);
      "apb_wr":
      apb_write(12'(hex(words[1])), hex(words[2]), count > 3 ? 4'(hex(words[3])) : 4'hF, 0);
      "apb_wr_err": apb_write(12'(hex(words[1])), hex(words[2]), 4'hF, 1);
      "apb_rd": check_read(12'(hex(words[1])), hex(words[2]), hex(words[3]));
      "mem_rd": check_memory(hex(words[1]), hex64(words[2]), hex64(words[3]));
      "apb_rd_err": begin
        logic [31:0] data;
        apb_read(12'(hex(words[1])), data, 1);
      end
      "push": begin
        apb_write(REG_JOB_ADDR, hex(words[1]), 4'hF, 0);
        apb_write(REG_JOB_PUSH, hex(words[2]), 4'hF, 0);
      end
      "wait_irq": wait_irq(dec(words[1]));
      "wait_idle": wait_idle(dec(words[1]));
      "wait_read": wait_read(hex(words[1]), dec(words[2]));
      "cycles": repeat (dec(words[1])) @(posedge clk);
      "rd_err": tb_top.u_mem.add_rd_err(hex(words[1]), hex(words[2]));
      "wr_err": tb_top.u_mem.add_wr_err(hex(words[1]), hex(words[2]));
      "rd_err_burst": tb_top.u_mem.add_rd_err_burst(hex(words[1]));
      "wr_err_burst":
      tb_top.u_mem.add_wr_err_burst(hex(words[1]), count > 2 ? 2'(hex(words[2])) : 2'b10);
      "wr_resp": tb_top.u_mem.set_write_delay(dec(words[1]));
      "clear_err": tb_top.u_mem.clear_err();
      "radar": tb_top.u_radar.start(hex(words[1]), dec(words[2]), dec(words[3]), dec(words[4]));
      "reset": begin
        assert_reset(dec(words[1]));
        keep_reset = 1;
      end
      "apb_at_reset": read_at_reset(12'(hex(words[1])), hex(words[2]), hex(words[3]));
      "apb_held_rd": access_held(0, 12'(hex(words[1])), hex(words[2]), hex(words[3]));
      "apb_held_wr": access_held(1, 12'(hex(words[1])), hex(words[2]), 32'h0);
      "dump": begin
        int dumped;
        dumped = tb_top.u_mem.dump({out_dir, "/", words[1]});
        note($sformatf("dumped %0d words to %s", dumped, words[1]));
      end
      default: ;
    endcase

    // Restart the background reads after the command that follows a wait_read
    if (polls_held && command != "wait_read" && rst_n) begin
      polls_held = 0;
      resume_polls();
    end
  endtask

  // Read the case, run it and report
  initial begin
    int fd;
    string line;
    int number = 0;
    bit keep_reset;

    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("axi_seed=%d", axi_seed));
    rng = 32'h9E37_79B9 ^ seed;
    if (rng == 0) rng = 1;
    log_fd = $fopen({out_dir, "/tb.log"}, "w");
    tb_top.u_mon.open(out_dir);
    tb_top.u_radar.log_fd = log_fd;
    tb_top.u_mem.configure(40, 80, seed);
    note($sformatf("case %s, seed %0d", case_dir, seed));
    note($sformatf("job check: %0d completed jobs expected",
                   tb_top.u_jobs.load({case_dir, "/jobs.txt"})));

    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) finish_run({"cannot open ", case_dir, "/case.txt"});
    forever begin
      if ($fgets(line, fd) == 0) break;
      number++;
      lines.push_back(chomp(line));
      line_numbers.push_back(number);
    end
    $fclose(fd);

    // Start from reset, and with +pwr_off clear CTRL.PWR_EN in every CTRL write
    pwr_off = $test$plusargs("pwr_off");
    repeat (StartResetCycles) @(posedge clk);
    release_reset();
    if (pwr_off) begin
      repeat (StartResetCycles) @(posedge clk);
      apb_write(REG_CTRL, 32'h0, 4'hF, 0);
      note("power control defeated: CTRL.PWR_EN cleared");
    end

    // A reset stays asserted if the next line presents an APB read at its release
    foreach (lines[i]) begin
      string words[$];
      execute(line_numbers[i], lines[i], keep_reset);
      if (keep_reset) begin
        string next_words[$];
        bit at_reset;
        at_reset = 0;
        for (int j = i + 1; j < lines.size(); j++) begin
          split(lines[j], next_words);
          if (next_words.size() != 0) begin
            at_reset = (next_words[0] == "apb_at_reset");
            break;
          end
        end
        if (!at_reset) release_reset();
      end
      split(lines[i], words);
      if (words.size() != 0 && words[0] == "end") break;
    end

    repeat (10) @(posedge clk);
    finish_run("");
  end

endmodule
