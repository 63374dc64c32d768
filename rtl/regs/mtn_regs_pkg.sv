// Global register map of the register block.

package mtn_regs_pkg;

  localparam logic [31:0] ID_VALUE = 32'h4D54_4E53;  // "MTNS"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;  // 1.0

  // GLOBAL REGION (byte offsets)
  localparam logic [11:0] GLOBAL_ID = 12'h000;
  localparam logic [11:0] GLOBAL_VERSION = 12'h004;
  localparam logic [11:0] GLOBAL_VARIANT = 12'h008;
  localparam logic [11:0] GLOBAL_CORE_STATUS = 12'h00C;
  localparam logic [11:0] GLOBAL_SCRATCH = 12'h010;
  localparam logic [11:0] GLOBAL_IRQ_STATUS = 12'h020;
  localparam logic [11:0] GLOBAL_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] GLOBAL_IRQ_RAW = 12'h028;
  localparam logic [11:0] TBL_DATA = 12'h100;  // eight words, word i at 0x100 + 4i
  localparam logic [11:0] TBL_TABLE = 12'h120;
  localparam logic [11:0] TBL_INDEX = 12'h124;
  localparam logic [11:0] TBL_COMMAND = 12'h128;
  localparam logic [11:0] TBL_STATUS = 12'h12C;
  localparam logic [11:0] TBL_RESULT = 12'h140;  // eight words, word i at 0x140 + 4i

  localparam int unsigned TBL_WORDS = 8;

  // TBL_STATUS fields
  localparam int unsigned TBL_STATUS_BUSY = 0;
  localparam int unsigned TBL_STATUS_DONE = 1;
  localparam int unsigned TBL_STATUS_CODE_LSB = 4;
  localparam int unsigned TBL_STATUS_INDEX_LSB = 16;

  // AXI4-Lite responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

endpackage
