// Register map of the control block.
package ero_ctl_pkg;

  // ADDRESSES
  localparam logic [15:0] A_ID = 16'h000;
  localparam logic [15:0] A_PARAMS = 16'h004;
  localparam logic [15:0] A_STATUS = 16'h008;
  localparam logic [15:0] A_WR_CAP = 16'h010;
  localparam logic [15:0] A_BURST_MIN = 16'h014;
  localparam logic [15:0] A_QUANTUM = 16'h018;
  localparam logic [15:0] A_POOL_CAP = 16'h01C;
  localparam logic [15:0] A_HOLD_CAP = 16'h020;
  localparam logic [15:0] A_MODE_CONN = 16'h100;
  localparam logic [15:0] A_MODE_CTRL = 16'h104;
  localparam logic [15:0] A_MODE_MAXH2C = 16'h108;
  localparam logic [15:0] A_MODE_ICD = 16'h10C;
  localparam logic [15:0] A_MODE_MSS = 16'h110;
  localparam logic [15:0] A_MODE_G = 16'h114;
  localparam logic [15:0] A_MODE_K = 16'h118;
  localparam logic [15:0] A_MODE_CMD = 16'h11C;
  localparam logic [15:0] A_GUAR_FREE = 16'h120;
  localparam logic [15:0] A_FENCE = 16'h124;
  localparam logic [15:0] A_CONN_STATUS = 16'h128;
  localparam logic [15:0] A_DIGEST_ERRS = 16'h12C;
  localparam logic [15:0] A_FAULT_STATUS = 16'h140;
  localparam logic [15:0] A_FAULT_HEAD = 16'h144;
  localparam logic [15:0] A_FAULT_POP = 16'h148;
  localparam logic [15:0] A_ERR_STATUS = 16'h180;
  localparam logic [15:0] A_ERR_HEAD = 16'h184;
  localparam logic [15:0] A_ERR_TAG = 16'h188;
  localparam logic [15:0] A_ERR_POP = 16'h18C;
  localparam logic [15:0] A_ERR_OVERFLOW = 16'h190;
  localparam logic [15:0] A_IRQ_STATUS = 16'h1C0;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h1C4;
  localparam logic [15:0] A_EXQ_STATUS = 16'h200;
  localparam logic [15:0] A_EXQ_POP = 16'h204;
  localparam logic [15:0] A_EXQ_DATA = 16'h400;  // 64 words, up to 0x4FC

  localparam logic [31:0] ID_VALUE = 32'h4552_4F31;

  // MODE COMMANDS
  localparam logic [1:0] MODE_CMD_COMMIT = 2'd1;
  localparam logic [1:0] MODE_CMD_LOAD = 2'd2;

  typedef enum logic [3:0] {
    REFUSE_NONE    = 4'd0,
    REFUSE_LOCKED  = 4'd1,  // role, G or K changed while enabled
    REFUSE_SHARE   = 4'd2,  // G below two cells, or G or K not whole cells
    REFUSE_GUAR    = 4'd3,  // not enough of the buffer left for G
    REFUSE_ALIGN   = 4'd4,  // alignment code not supported
    REFUSE_SCHED   = 4'd5,  // weight zero or MSS too small
    REFUSE_DISABLE = 4'd6,  // disabling needs a completed, closed and popped fence
    REFUSE_MAXH2C  = 4'd7,  // maximum H2C data size under 4 KiB or not whole dwords
    REFUSE_FENCED  = 4'd8,  // an enabled connection with a fence kept enabled
    REFUSE_GRANT_WAIT = 4'd9  // disabling while a grant of the connection waits on rxcr
  } refuse_e;

endpackage
