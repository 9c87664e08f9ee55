// Scratchpad macro sleep

module wf_pwr (
    clk,
    rst_n,
    regs_pwr_en,
    cmd_busy,
    cmd_act_slot_use,
    cmd_wgt_use,
    pwr_act_sleep,
    pwr_wgt_sleep
);

  // Shared include tables are only partly used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Size the lower activation macro
  localparam integer PWR_ACT_LOW_WORDS = 512;
  localparam integer PWR_ACT_MACROS = 2;

  input wire clk;
  input wire rst_n;
  input wire regs_pwr_en;
  // Slot use already implies a busy command processor, so cmd_busy is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cmd_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SPAD_ACT_SLOTS-1:0] cmd_act_slot_use;
  input wire cmd_wgt_use;
  output reg [SPAD_ACT_BANKS*PWR_ACT_MACROS-1:0] pwr_act_sleep;
  output reg [SPAD_WGT_BANKS-1:0] pwr_wgt_sleep;

  wire [SPAD_ACT_SLOTS-1:0] pwr_low_touch;
  wire [SPAD_ACT_SLOTS-1:0] pwr_high_touch;
  wire                      pwr_low_sleep;
  wire                      pwr_high_sleep;
  wire                      pwr_wgt_idle;

  // Map slots onto macros
  genvar slot;
  generate
    for (slot = 0; slot < SPAD_ACT_SLOTS; slot = slot + 1) begin : g_slot
      localparam integer FIRST_WORD = slot * SPAD_ACT_SLOT_WORDS;
      localparam integer LAST_WORD = FIRST_WORD + SPAD_ACT_SLOT_WORDS - 1;
      localparam [0:0] IN_LOW = (FIRST_WORD < PWR_ACT_LOW_WORDS);
      localparam [0:0] IN_HIGH = (LAST_WORD >= PWR_ACT_LOW_WORDS);

      assign pwr_low_touch[slot]  = cmd_act_slot_use[slot] & IN_LOW;
      assign pwr_high_touch[slot] = cmd_act_slot_use[slot] & IN_HIGH;
    end
  endgenerate

  // Sleep macros no slot in use touches
  assign pwr_low_sleep  = regs_pwr_en & ~|pwr_low_touch;
  assign pwr_high_sleep = regs_pwr_en & ~|pwr_high_touch;
  assign pwr_wgt_idle   = regs_pwr_en & ~cmd_wgt_use;

  // Register sleep lines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_act_sleep <= {(SPAD_ACT_BANKS * PWR_ACT_MACROS) {1'b0}};
      pwr_wgt_sleep <= {SPAD_WGT_BANKS{1'b0}};
    end else begin
      pwr_act_sleep <= {SPAD_ACT_BANKS{pwr_high_sleep, pwr_low_sleep}};
      pwr_wgt_sleep <= {SPAD_WGT_BANKS{pwr_wgt_idle}};
    end
  end

endmodule
