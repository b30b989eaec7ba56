// twig_seq_apb_pkg: bus widths, register offsets, field positions and identification of the APB4
// front end (doc/twig_seq_apb.rst, "Register map"). The map is the same for every parameter set.
package twig_seq_apb_pkg;

  // ---------------------------------------------------------------- bus
  localparam int APB_ADDR_W = 12;  // a 4 KiB window; the SoC decodes the rest into psel
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;

  // Registers are words at paddr[5:2]; every other paddr bit must be 0 for a mapped register.
  localparam int REG_IDX_LSB = 2;
  localparam int REG_IDX_W = 4;

  localparam logic [REG_IDX_W-1:0] REG_ID = 4'h0;  // 0x000
  localparam logic [REG_IDX_W-1:0] REG_PARAMS0 = 4'h1;  // 0x004
  localparam logic [REG_IDX_W-1:0] REG_PARAMS1 = 4'h2;  // 0x008
  localparam logic [REG_IDX_W-1:0] REG_PARAMS2 = 4'h3;  // 0x00C
  localparam logic [REG_IDX_W-1:0] REG_PARAMS3 = 4'h4;  // 0x010
  localparam logic [REG_IDX_W-1:0] REG_CMD = 4'h8;  // 0x020
  localparam logic [REG_IDX_W-1:0] REG_RES = 4'h9;  // 0x024
  localparam logic [REG_IDX_W-1:0] REG_FIFO_STATUS = 4'hA;  // 0x028
  localparam logic [REG_IDX_W-1:0] REG_ERR_COUNT = 4'hB;  // 0x02C
  localparam logic [REG_IDX_W-1:0] REG_CORE_STATUS = 4'hC;  // 0x030
  localparam logic [REG_IDX_W-1:0] REG_IRQ_STATUS = 4'hD;  // 0x034
  localparam logic [REG_IDX_W-1:0] REG_IRQ_MASK = 4'hE;  // 0x038
  localparam logic [REG_IDX_W-1:0] REG_RES_THRESH = 4'hF;  // 0x03C

  // ---------------------------------------------------------------- identification
  localparam logic [15:0] BLOCK_ID = 16'h5453;  // ASCII "TS"
  localparam logic [7:0] SPEC_MAJOR = 8'd2;
  localparam logic [7:0] SPEC_MINOR = 8'd0;
  localparam int PARAM_FIELD_W = 8;  // each PARAMS field but TIMEOUT_CYC
  localparam int TIMEOUT_FIELD_W = 16;

  // ---------------------------------------------------------------- FIFOs
  localparam int DEPTH_MIN = 2;
  localparam int DEPTH_MAX = 64;
  localparam int LEVEL_FIELD_W = 8;  // FIFO_STATUS levels and RES_THRESH, sized for DEPTH_MAX

  localparam int FS_CMD_LEVEL_LSB = 0;
  localparam int FS_CMD_EMPTY_BIT = 8;
  localparam int FS_CMD_FULL_BIT = 9;
  localparam int FS_CMD_OVF_BIT = 10;
  localparam int FS_RES_LEVEL_LSB = 16;
  localparam int FS_RES_EMPTY_BIT = 24;
  localparam int FS_RES_FULL_BIT = 25;
  localparam int FS_RES_UNF_BIT = 26;

  localparam int ERR_COUNT_W = 16;  // OVF_COUNT [15:0], UNF_COUNT [31:16], saturating
  localparam int EC_OVF_LSB = 0;
  localparam int EC_UNF_LSB = 16;

  // ---------------------------------------------------------------- core and interrupt
  localparam int CS_BUSY_BIT = 0;
  localparam int CS_FAIL_BIT = 1;
  localparam int CS_LIN_ALARM_BIT = 2;
  localparam int CS_IRQ_BIT = 3;

  // IRQ_STATUS and IRQ_MASK bits.
  localparam int IRQ_W = 5;
  localparam int IRQ_RES_THR = 0;  // level: result level at or over RES_THRESH
  localparam int IRQ_CMD_ROOM = 1;  // level: command FIFO not full
  localparam int IRQ_CMD_OVF = 2;  // sticky, write-one-to-clear
  localparam int IRQ_RES_UNF = 3;  // sticky, write-one-to-clear
  localparam int IRQ_CORE = 4;  // level: the core's irq

endpackage
