// Register map of the APB block, shared by the register file and the monitor
package dsn_regs_pkg;

  localparam int unsigned REG_W = 32;
  localparam int unsigned REG_INDEX_W = 10;  // word address, paddr[11:2]

  // Word addresses
  localparam logic [REG_INDEX_W-1:0] ADDR_ID = 10'h000;
  localparam logic [REG_INDEX_W-1:0] ADDR_BUILD = 10'h001;
  localparam logic [REG_INDEX_W-1:0] ADDR_CTRL = 10'h002;
  localparam logic [REG_INDEX_W-1:0] ADDR_TX_MODE = 10'h003;
  localparam logic [REG_INDEX_W-1:0] ADDR_RX_MODE = 10'h004;
  localparam logic [REG_INDEX_W-1:0] ADDR_DEC_CFG = 10'h005;
  localparam logic [REG_INDEX_W-1:0] ADDR_LATENCY = 10'h006;
  localparam logic [REG_INDEX_W-1:0] ADDR_SD_THRESHOLD = 10'h007;
  localparam logic [REG_INDEX_W-1:0] ADDR_SD_FRAMES = 10'h008;
  localparam logic [REG_INDEX_W-1:0] ADDR_ERRINS = 10'h009;
  localparam logic [REG_INDEX_W-1:0] ADDR_IRQ_STATUS = 10'h00A;
  localparam logic [REG_INDEX_W-1:0] ADDR_IRQ_ENABLE = 10'h00B;
  localparam logic [REG_INDEX_W-1:0] ADDR_STATUS = 10'h00C;
  localparam logic [REG_INDEX_W-1:0] ADDR_LANE_MODE = 10'h00D;
  localparam logic [REG_INDEX_W-1:0] ADDR_DESKEW_STATUS = 10'h00E;
  localparam logic [REG_INDEX_W-1:0] ADDR_LANE_MAP = 10'h00F;
  localparam logic [REG_INDEX_W-1:0] ADDR_DESKEW_SKEW = 10'h01B;
  localparam logic [REG_INDEX_W-1:0] ADDR_FRAME_CORR = 10'h014;
  // Counters sit at ADDR_COUNTER_BASE + index, FRAME_CORR among them is read-only
  localparam logic [REG_INDEX_W-1:0] ADDR_COUNTER_BASE = 10'h010;
  localparam int unsigned COUNTER_SLOTS = 11;

  // Counters by their slot in the counter block
  typedef enum int unsigned {
    CNT_CORR_ONES   = 0,
    CNT_CORR_ZEROS  = 1,
    CNT_UNCORR_ROWS = 2,
    CNT_UNCORR_CW   = 3,
    CNT_FRAME_CORR  = 4,
    CNT_OVERRUNS    = 5,
    CNT_EARLY_DEP   = 6,
    CNT_TX_FILL     = 7,
    CNT_OOF_EVENTS  = 8,
    CNT_DEC_ACTIVE  = 9,
    CNT_CYCLES      = 10
  } counter_e;

  // Reset values
  localparam logic [REG_W-1:0] ID_VALUE = 32'hD5EC_0100;
  localparam logic [REG_W-1:0] DEC_CFG_RESET = 32'h0000_0024;
  localparam logic [REG_W-1:0] LATENCY_RESET = 32'd2541;
  localparam logic [REG_W-1:0] SD_THRESHOLD_RESET = 32'd1024;
  localparam logic [REG_W-1:0] SD_FRAMES_RESET = 32'd8;

  // Writable fields
  localparam logic [REG_W-1:0] CTRL_MASK = 32'h0000_0007;
  localparam logic [REG_W-1:0] TX_MODE_MASK = 32'h0000_0001;
  localparam logic [REG_W-1:0] RX_MODE_MASK = 32'h0000_0003;
  localparam logic [REG_W-1:0] DEC_CFG_MASK = 32'h0000_00FF;
  localparam logic [REG_W-1:0] LATENCY_MASK = 32'h0000_1FFF;
  localparam logic [REG_W-1:0] SD_THRESHOLD_MASK = 32'h000F_FFFF;
  localparam logic [REG_W-1:0] SD_FRAMES_MASK = 32'h0000_00FF;
  localparam logic [REG_W-1:0] ERRINS_MASK = 32'h8000_FFFF;
  localparam logic [REG_W-1:0] LANE_MODE_MASK = 32'h0000_0001;

  // Field places
  localparam int unsigned CTRL_TX_RESET = 0;
  localparam int unsigned CTRL_RX_RESET = 1;
  localparam int unsigned CTRL_LOOPBACK = 2;
  localparam int unsigned TX_MODE_ANNOUNCED = 8;
  localparam int unsigned TX_MODE_APPLIED = 9;
  localparam int unsigned RX_MODE_CURRENT = 8;
  localparam int unsigned DEC_CFG_VETO_LSB = 4;
  localparam int unsigned LATENCY_ACTIVE_LSB = 16;
  localparam int unsigned ERRINS_ENABLE = 31;
  localparam int unsigned BUILD_RS = 0;
  localparam int unsigned BUILD_ERR_INS = 1;
  localparam int unsigned BUILD_DECODERS_LSB = 8;
  localparam int unsigned BUILD_D_RX_LSB = 16;
  localparam int unsigned LANE_MODE_FOUR_LANE = 0;
  localparam int unsigned LANE_MODE_ACTIVE = 8;
  localparam int unsigned LANE_MODE_DELAY_LSB = 16;

  // STATUS bits
  localparam int unsigned STATUS_IN_FRAME = 0;
  localparam int unsigned STATUS_LOF = 1;
  localparam int unsigned STATUS_MF_LOCKED = 2;
  localparam int unsigned STATUS_SD = 3;
  localparam int unsigned STATUS_RX_RS = 4;
  localparam int unsigned STATUS_TX_RS = 5;

  // DESKEW_STATUS bits, and LANE_MAP with two bits of logical lane per physical lane
  localparam int unsigned DESKEW_LOCKED = 0;
  localparam int unsigned DESKEW_IN_FRAME_LSB = 4;
  localparam int unsigned DESKEW_LOF_LSB = 8;
  localparam int unsigned DESKEW_LANE_OOF = 16;
  localparam int unsigned DESKEW_SLIP = 17;
  localparam int unsigned DESKEW_LANE_MISSING = 18;
  localparam int unsigned DESKEW_MFAS = 19;
  localparam int unsigned DESKEW_SKEW_OVER = 20;
  localparam int unsigned LANE_MAP_VALID_LSB = 8;

  // Interrupt causes
  localparam int unsigned IRQ_CAUSES = 10;
  localparam int unsigned IRQ_OOF = 0;
  localparam int unsigned IRQ_LOF = 1;
  localparam int unsigned IRQ_MF_LOST = 2;
  localparam int unsigned IRQ_UNCORR = 3;
  localparam int unsigned IRQ_SD = 4;
  localparam int unsigned IRQ_OVERRUN = 5;
  localparam int unsigned IRQ_EARLY = 6;
  localparam int unsigned IRQ_TX_FILL = 7;
  localparam int unsigned IRQ_RX_MODE = 8;
  localparam int unsigned IRQ_DESKEW_LOST = 9;

endpackage
