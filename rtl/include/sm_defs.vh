// ============================================================================
// sm_defs.vh : shared widths, encodings and register map
// ============================================================================
// Included inside module bodies, so every name is a localparam.

// verilog_format: off (constant table)
// ----------------------------------------------------------------------------
// Block size
// ----------------------------------------------------------------------------
`define SM_CONFIG_SIZE
`include "sm_config.vh"
`undef SM_CONFIG_SIZE
localparam SM_SLOTS         = SM_CFG_SLOTS;
localparam SM_SLOT_W        = 4;
localparam SM_ADDR_W        = 14;   // word address, 16,384 words
localparam SM_WORDS_W       = 15;   // word count 1 .. 16,384
localparam SM_DATA_W        = 72;   // logical word, largest slot
localparam SM_PHYS_W        = 73;   // logical word plus spare column
localparam SM_BIT_W         = 7;    // physical bit index 0 .. 72
localparam SM_BE_W          = 9;    // byte enables of a 72-bit word
localparam SM_FOLD_W        = 3;    // log2 of the column fold, 0 .. 4

// ----------------------------------------------------------------------------
// ROM slots
// ----------------------------------------------------------------------------
// A table without a ROM row still builds one ROM lane, so that no vector
// has zero width. The lane has no collar, its outputs are tied to 0 and it
// is never enabled, so it stays a candidate that no session takes.
localparam SM_ROMS          = SM_CFG_ROMS;
localparam SM_ROM_LANES     = (SM_ROMS > 0) ? SM_ROMS : 1;
localparam SM_ROM_MAX       = 4;
localparam SM_ROM_W         = 2;    // ROM index in the registers
localparam SM_CANDS         = SM_SLOTS + SM_ROM_LANES;
localparam SM_CAND_W        = 5;    // RAM slots, then ROM slots
localparam SM_SIG_W         = 32;
localparam [31:0] SM_CRC_POLY = 32'h04C1_1DB7;
localparam [31:0] SM_SIG_INIT = 32'hFFFF_FFFF;

// ----------------------------------------------------------------------------
// March microcode element (one 32-bit word)
// ----------------------------------------------------------------------------
localparam SM_ELEMS         = 16;
localparam SM_ELEM_W        = 4;
localparam SM_OPS           = 8;
localparam SM_PHASE_W       = 3;
localparam SM_OPCODE_W      = 3;    // {kind[1:0], polarity}

localparam SM_UC_OPCNT_LSB  = 24;   // [26:24] operation count minus one
localparam SM_UC_DOWN_BIT   = 27;   // [27]    1: descending
localparam SM_UC_SWEEP_LSB  = 28;   // [29:28] sweep order
localparam SM_UC_PORT_BIT   = 30;   // [30]    0: port A, 1: port B
localparam SM_UC_RSVD_MASK  = 32'h8000_0000;

localparam [1:0] SM_OPK_WRITE  = 2'd0;
localparam [1:0] SM_OPK_READ   = 2'd1;   // read and compare
localparam [1:0] SM_OPK_READNC = 2'd2;   // read, no compare
localparam [1:0] SM_OPK_PAUSE  = 2'd3;   // retention pause

localparam [1:0] SM_SWEEP_COL  = 2'd0;   // fast column, linear order
localparam [1:0] SM_SWEEP_ROW  = 2'd1;   // fast row
localparam [1:0] SM_SWEEP_CPL  = 2'd2;   // address complement pairs
localparam [1:0] SM_SWEEP_RSVD = 2'd3;

// ----------------------------------------------------------------------------
// Algorithm select
// ----------------------------------------------------------------------------
localparam [1:0] SM_ALGO_MATS   = 2'd0;
localparam [1:0] SM_ALGO_MARCHC = 2'd1;
localparam [1:0] SM_ALGO_UCODE  = 2'd2;
localparam [1:0] SM_ALGO_RSVD   = 2'd3;

// ----------------------------------------------------------------------------
// Port level
// ----------------------------------------------------------------------------
localparam [1:0] SM_PORTM_ELEM   = 2'd0;  // each element on its own port
localparam [1:0] SM_PORTM_A      = 2'd1;  // every element on port A
localparam [1:0] SM_PORTM_B      = 2'd2;  // every element on port B
localparam [1:0] SM_PORTM_A_B    = 2'd3;  // a port A pass, then a port B pass
localparam       SM_PORT_A       = 1'b0;
localparam       SM_PORT_B       = 1'b1;

// ----------------------------------------------------------------------------
// Data backgrounds
// ----------------------------------------------------------------------------
localparam SM_BGK_W         = 3;
localparam SM_BGIDX_W       = 7;    // walking bit index 0 .. 72
localparam SM_BG_KINDS      = 5;
localparam [2:0] SM_BG_SOLID   = 3'd0;
localparam [2:0] SM_BG_CHECKER = 3'd1;
localparam [2:0] SM_BG_ROWSTR  = 3'd2;
localparam [2:0] SM_BG_COLSTR  = 3'd3;
localparam [2:0] SM_BG_WALK    = 3'd4;

// ----------------------------------------------------------------------------
// Broadcast bus
// ----------------------------------------------------------------------------
localparam SM_TAG_W         = 6;
localparam SM_RING_DEPTH    = 64;
localparam [1:0] SM_BOP_WRITE  = 2'd0;
localparam [1:0] SM_BOP_READ   = 2'd1;
localparam [1:0] SM_BOP_READNC = 2'd2;

// Tag history ring entry
//   [13:0]  step address      [14]    mirror (second word of a pair)
//   [18:15] element           [21:19] background kind
//   [28:22] walking index     [29]    port
//   [32:30] phase
localparam SM_RING_W        = 33;

// ----------------------------------------------------------------------------
// Collar pipeline
// ----------------------------------------------------------------------------
// An operation on the bus output of sm_seq in cycle t presents its compare
// result (fail summary, analyzer vector) at every collar output in cycle
// t + SM_CMP_LAT, whatever the slot's read latency.
localparam SM_CMP_LAT       = 6;
localparam SM_INFLIGHT      = SM_CMP_LAT + 2;
localparam SM_FQ_DEPTH      = 16;
localparam SM_FQ_LVL_W      = 5;
localparam SM_FQ_HIWATER    = SM_FQ_DEPTH - SM_INFLIGHT;
localparam SM_DIR_LAT       = 4;    // direct-access read data, cycles after accept

// Direct-access operations (backdoor and transparent engine)
localparam SM_DOP_W         = 3;
localparam [2:0] SM_DOP_READ    = 3'd0;  // backdoor read
localparam [2:0] SM_DOP_WRITE   = 3'd1;  // backdoor write under byte enables
localparam [2:0] SM_DOP_ARM     = 3'd2;  // transparent read of v, arms the record
localparam [2:0] SM_DOP_CPL     = 3'd3;  // transparent write of the complement
localparam [2:0] SM_DOP_CHECK   = 3'd4;  // transparent read of the complement
localparam [2:0] SM_DOP_RESTORE = 3'd5;  // transparent write of the saved value
localparam [2:0] SM_DOP_DREAD   = 3'd6;  // backdoor read through a port's decoder
localparam [2:0] SM_DOP_SREAD   = 3'd7;  // in-field ROM read into the signature

// ----------------------------------------------------------------------------
// Fail FIFO record (two words in the read window)
// ----------------------------------------------------------------------------
//   word 0: [13:0] address  [20:14] bit  [21] multi  [25:22] memory
//           [29:26] element [30] port    [31] valid
//   word 1: [2:0] phase     [5:3] background kind    [12:6] walking index
//           [13] mirror
localparam SM_FIFO_DEPTH    = 64;
localparam SM_FIFO_LVL_W    = 7;
localparam SM_REC_W         = 46;

// ----------------------------------------------------------------------------
// Power tokens and scheduling
// ----------------------------------------------------------------------------
localparam SM_TOK_W         = 8;
localparam SM_WEIGHT_W      = 4;
localparam SM_GROUP_W       = 4;    // group 0: no exclusion

// ----------------------------------------------------------------------------
// Repair and fuse records
// ----------------------------------------------------------------------------
localparam SM_SPARE_WORDS   = 4;
localparam SM_SPARE_IDX_W   = 2;
localparam SM_SPARE_CNT_W   = 3;    // 0 .. 4 spare words
localparam SM_FUSE_RECORDS  = 128;
localparam SM_FUSE_ADDR_W   = 7;
localparam SM_FUSE_CNT_W    = 8;    // 0 .. 128 records used
localparam SM_FUSE_PGM_TIMEOUT = 4096;

// Fuse record (one 32-bit word, programmed bits read as 1)
//   [31]    commit, programmed last      [30:26] check, zeros in [25:0]
//   [25:22] slot                         [21]    kind, 1 spare column
//   [20:14] reserved, 0                  [13:0]  word address or bit index
localparam SM_FR_COMMIT     = 31;
localparam SM_FR_CHECK_LSB  = 26;
localparam SM_FR_CHECK_W    = 5;
localparam SM_FR_INFO_W     = 26;
localparam SM_FR_SLOT_LSB   = 22;
localparam SM_FR_KIND       = 21;
localparam SM_FR_RSVD_LSB   = 14;
localparam SM_FR_RSVD_W     = 7;
localparam SM_FR_ADDR_LSB   = 0;

// REPAIR_CTRL commands (write one, read as zero)
localparam SM_RCMD_MERGE    = 0;
localparam SM_RCMD_PROGRAM  = 1;
localparam SM_RCMD_CLEAR    = 2;

// REPAIR_MODE fields
localparam SM_RMODE_RAW     = 0;
localparam SM_RMODE_BIRA_EN = 1;

// REPAIR_STATUS bits
localparam SM_RSTAT_LOADING  = 0;
localparam SM_RSTAT_LOADED   = 1;
localparam SM_RSTAT_BUSY     = 2;
localparam SM_RSTAT_MERGED   = 3;
localparam SM_RSTAT_PGM_DONE = 4;
localparam SM_RSTAT_PGM_FULL = 5;
localparam SM_RSTAT_PGM_TOUT = 6;
localparam SM_RSTAT_LOAD_ERR = 7;

// REPAIR[m][k] fields
localparam SM_REP_VALID     = 16;
localparam SM_REP_FUSED     = 17;
localparam SM_REP_ALLOC_V0  = 15;   // ALLOC_WORD: valid of the low address
localparam SM_REP_ALLOC_HI  = 16;   // ALLOC_WORD: high address
localparam SM_REP_ALLOC_V1  = 31;   // ALLOC_WORD: valid of the high address
localparam SM_REP_ENTRIES   = 5;    // spare words 0 .. 3, then the column
localparam SM_FUSE_USED_FULL = 8;   // FUSE_USED: FULL bit

// ----------------------------------------------------------------------------
// Transparent in-field engine
// ----------------------------------------------------------------------------
localparam SM_TE_SHARE_MAX  = 16;   // N, test operations per window
localparam SM_TE_N_W        = 5;
localparam SM_TE_WIN_W      = 10;   // W, window in cycles, up to 1,023
localparam [1:0] SM_TE_PORT_A   = 2'd0;
localparam [1:0] SM_TE_PORT_B   = 2'd1;
localparam [1:0] SM_TE_PORT_ALT = 2'd2;
localparam [1:0] SM_TE_PORT_RSVD = 2'd3;

// TE_CTRL fields (START and ABORT write one, read as zero)
localparam SM_TE_CTRL_START    = 0;
localparam SM_TE_CTRL_ABORT    = 1;
localparam SM_TE_CTRL_PORT_LSB = 4;     // [5:4]

// TE_SHARE fields
localparam SM_TE_SHARE_N_LSB   = 0;     // [4:0]
localparam SM_TE_SHARE_W_LSB   = 16;    // [25:16]
localparam [31:0] SM_TE_SHARE_RESET = 32'h0040_0008;

// TE_STATUS bits
localparam SM_TST_BUSY         = 0;
localparam SM_TST_DONE         = 1;
localparam SM_TST_FAIL         = 2;
localparam SM_TST_ABORTED      = 3;
localparam SM_TST_SESSION      = 4;
localparam SM_TST_SLOT_LSB     = 8;     // [11:8]

// TE_FAIL_ADDR fields
localparam SM_TFA_BIT_LSB      = 14;    // [20:14]
localparam SM_TFA_SLOT_LSB     = 21;    // [24:21]
localparam SM_TFA_PORT         = 25;
localparam SM_TFA_VALID        = 31;

// in-field fail record
localparam [3:0] SM_TE_REC_ELEM  = 4'd15;
localparam [2:0] SM_TE_REC_PHASE = 3'd2;

// ----------------------------------------------------------------------------
// TAP
// ----------------------------------------------------------------------------
localparam SM_TAP_IR_W      = 4;
localparam [3:0] SM_IR_IDCODE   = 4'h1;
localparam [3:0] SM_IR_ACCESS   = 4'h8;
localparam [3:0] SM_IR_STATUS   = 4'h9;
localparam [3:0] SM_IR_BYPASS   = 4'hF;
localparam [31:0] SM_TAP_IDCODE = 32'h1534_D001;
localparam [3:0] SM_TAP_IR_CAPTURE = 4'b0101;

// data register lengths
localparam SM_TAP_IDCODE_W  = 32;
localparam SM_TAP_ACCESS_W  = 46;
localparam SM_TAP_STATUS_W  = 8;
localparam SM_TAP_BYPASS_W  = 1;

// access register fields
localparam SM_TAP_ACC_GO      = 0;
localparam SM_TAP_ACC_WRITE   = 1;
localparam SM_TAP_ACC_ADDR_LO = 2;    // [13:2] byte address, [3:2] status
localparam SM_TAP_ACC_DATA_LO = 14;   // [45:14] write or read data

// access status codes
localparam [1:0] SM_TAP_OK     = 2'd0;
localparam [1:0] SM_TAP_ERROR  = 2'd1;
localparam [1:0] SM_TAP_BUSY   = 2'd2;
localparam [1:0] SM_TAP_RESET  = 2'd3;

// ----------------------------------------------------------------------------
// Register map (byte offsets, 4 KiB window)
// ----------------------------------------------------------------------------
localparam SM_PADDR_W       = 12;
localparam [11:0] SM_REG_ID          = 12'h000;
localparam [11:0] SM_REG_CTRL        = 12'h004;
localparam [11:0] SM_REG_MODE        = 12'h008;
localparam [11:0] SM_REG_PROG        = 12'h00C;
localparam [11:0] SM_REG_BGSEL       = 12'h010;
localparam [11:0] SM_REG_LOOPS       = 12'h014;
localparam [11:0] SM_REG_ADDR_LO     = 12'h018;
localparam [11:0] SM_REG_ADDR_HI     = 12'h01C;
localparam [11:0] SM_REG_PAUSE       = 12'h020;
localparam [11:0] SM_REG_STOP_N      = 12'h024;
localparam [11:0] SM_REG_BUDGET      = 12'h028;
localparam [11:0] SM_REG_WAIT_LIMIT  = 12'h030;
localparam [11:0] SM_REG_HOLD_LIMIT  = 12'h034;
localparam [11:0] SM_REG_QTIMEOUT    = 12'h038;
localparam [11:0] SM_REG_TESTMODE    = 12'h03C;
localparam [11:0] SM_REG_STATUS      = 12'h040;
localparam [11:0] SM_REG_SLOT_FAIL   = 12'h044;
localparam [11:0] SM_REG_SLOT_DONE   = 12'h048;
localparam [11:0] SM_REG_UNSCHED     = 12'h04C;
localparam [11:0] SM_REG_QTIMED      = 12'h050;
localparam [11:0] SM_REG_INT_EN      = 12'h054;
localparam [11:0] SM_REG_INT_STATUS  = 12'h058;
localparam [11:0] SM_REG_SESS_CYC    = 12'h05C;
localparam [11:0] SM_REG_RUN_CYC     = 12'h060;
localparam [11:0] SM_REG_WAIT_CYC    = 12'h064;
localparam [11:0] SM_REG_SESS_COUNT  = 12'h068;
localparam [11:0] SM_REG_FIFO_STAT   = 12'h06C;
localparam [11:0] SM_REG_FIFO_DATA0  = 12'h070;
localparam [11:0] SM_REG_FIFO_DATA1  = 12'h074;
localparam [11:0] SM_REG_BD_ADDR     = 12'h078;
localparam [11:0] SM_REG_BD_CMD      = 12'h07C;
localparam [11:0] SM_REG_BD_DATA0    = 12'h080;
localparam [11:0] SM_REG_BD_DATA1    = 12'h084;
localparam [11:0] SM_REG_BD_DATA2    = 12'h088;
localparam [11:0] SM_REG_BD_FLAGS    = 12'h08C;
localparam [11:0] SM_REG_FAIL_CNT    = 12'h0C0;   // 16 words, one per memory
localparam [11:0] SM_REG_GEOM        = 12'h100;   // 16 words, read-only
localparam [11:0] SM_REG_SLOT_CFG    = 12'h140;   // 16 words
localparam [11:0] SM_REG_UCODE       = 12'h180;   // 16 words
localparam [11:0] SM_REG_ROM         = 12'h1C0;   // 16 words, read-only

// repair and fuse interface
localparam [11:0] SM_REG_REPAIR_CTRL   = 12'h200;
localparam [11:0] SM_REG_REPAIR_MODE   = 12'h204;
localparam [11:0] SM_REG_REPAIR_STATUS = 12'h208;
localparam [11:0] SM_REG_LOAD_ERR      = 12'h20C;
localparam [11:0] SM_REG_REPAIRABLE    = 12'h210;
localparam [11:0] SM_REG_UNREPAIRABLE  = 12'h214;
localparam [11:0] SM_REG_FUSE_USED     = 12'h218;
localparam [11:0] SM_REG_REPAIR_SLOT   = 12'h300;   // 8 words per slot
localparam        SM_REPAIR_SLOT_STRIDE = 32;       // bytes

// transparent in-field engine
localparam [11:0] SM_REG_TE_CTRL       = 12'h240;
localparam [11:0] SM_REG_TE_SHARE      = 12'h244;
localparam [11:0] SM_REG_TE_SLOTS      = 12'h248;
localparam [11:0] SM_REG_TE_STATUS     = 12'h24C;
localparam [11:0] SM_REG_TE_FAIL       = 12'h250;
localparam [11:0] SM_REG_TE_FAIL_ADDR  = 12'h254;
localparam [11:0] SM_REG_TE_QTIMED     = 12'h258;

// ECC window
localparam [11:0] SM_REG_ECC_CORR      = 12'h280;
localparam [11:0] SM_REG_ECC_UNCORR    = 12'h284;
localparam [11:0] SM_REG_ECC_PARTIAL   = 12'h288;
localparam [11:0] SM_REG_ECC_ENC_FAIL  = 12'h28C;
localparam [11:0] SM_REG_ECC_GEOM      = 12'h2C0;   // 16 words, read-only

// ROM window
localparam [11:0] SM_REG_ROM_DONE      = 12'h500;
localparam [11:0] SM_REG_ROM_FAIL      = 12'h504;
localparam [11:0] SM_REG_ROM_UNSCHED   = 12'h508;
localparam [11:0] SM_REG_ROM_QTIMED    = 12'h50C;
localparam [11:0] SM_REG_ROM_TE_SLOTS  = 12'h510;
localparam [11:0] SM_REG_ROM_TE_FAIL   = 12'h514;
localparam [11:0] SM_REG_ROM_TE_QTIMED = 12'h518;
localparam [11:0] SM_REG_ROM_GEOM      = 12'h520;   // 4 words, read-only
localparam [11:0] SM_REG_ROM_CFG       = 12'h530;   // 4 words
localparam [11:0] SM_REG_ROM_EXP       = 12'h540;   // 4 words
localparam [11:0] SM_REG_ROM_SIG       = 12'h550;   // 4 words, read-only
localparam [11:0] SM_REG_ROM_TE_SIG    = 12'h560;   // 4 words, read-only
localparam        SM_TESTMODE_ROM      = 4;
localparam        SM_BD_ADDR_ROM       = 20;
localparam        SM_TST_ROM           = 12;
localparam        SM_TFA_ROM           = 26;

// register windows of the units outside the register file
localparam [11:0] SM_WIN_REPAIR_LO   = 12'h200;   // 0x200 .. 0x23F
localparam [11:0] SM_WIN_REPAIR_HI   = 12'h23F;
localparam [11:0] SM_WIN_TE_LO       = 12'h240;   // 0x240 .. 0x27F
localparam [11:0] SM_WIN_TE_HI       = 12'h27F;
localparam [11:0] SM_WIN_ECC_LO      = 12'h280;   // 0x280 .. 0x2FF
localparam [11:0] SM_WIN_ECC_HI      = 12'h2FF;
localparam [11:0] SM_WIN_SLOT_LO     = 12'h300;   // 0x300 .. 0x4FF, repair
localparam [11:0] SM_WIN_SLOT_HI     = 12'h4FF;
localparam [11:0] SM_WIN_ROM_LO      = 12'h500;   // 0x500 .. 0x56F, ROM slots
localparam [11:0] SM_WIN_ROM_HI      = 12'h56F;

localparam [31:0] SM_ID_VALUE        = 32'h534D_0300;

// CTRL command bits (write one, read as zero)
localparam SM_CMD_START     = 0;
localparam SM_CMD_ABORT     = 1;
localparam SM_CMD_RESUME    = 2;
localparam SM_CMD_FIFO_CLR  = 3;

// MODE fields
localparam SM_MODE_PARALLEL = 0;
localparam SM_MODE_ALGO_LSB = 1;    // [2:1]
localparam SM_MODE_LOG_EN   = 3;
localparam SM_MODE_PORT_LSB = 4;    // [5:4] port mode
localparam SM_MODE_ENC_PATH = 6;    // encoder-path test of ECC slots

// STATUS bits
localparam SM_ST_BUSY       = 0;
localparam SM_ST_DONE       = 1;
localparam SM_ST_PASS       = 2;
localparam SM_ST_STOPPED    = 3;
localparam SM_ST_ABORTED    = 4;
localparam SM_ST_WAIT_OVER  = 5;
localparam SM_ST_TOKENS     = 6;
localparam SM_ST_SESSION    = 7;

// Interrupt sources (INT_EN, INT_STATUS)
localparam SM_INT_DONE      = 0;
localparam SM_INT_STOP      = 1;
localparam SM_INT_FIFO      = 2;
localparam SM_INT_QTIMEOUT  = 3;
localparam SM_INT_WAIT_OVER = 4;
localparam SM_INT_REPAIR    = 5;
localparam SM_INT_TE_DONE   = 6;
localparam SM_INT_TE_FAIL   = 7;
localparam SM_INT_ECC       = 8;
localparam SM_INT_W         = 9;

// BD_CMD and BD_FLAGS fields
localparam SM_BD_GO         = 0;
localparam SM_BD_WRITE      = 1;
localparam SM_BD_DECODE     = 2;
localparam SM_BD_PORT       = 3;    // decoder of port B
localparam SM_BD_BE_LSB     = 4;    // [12:4]
localparam SM_BDF_CORR      = 0;
localparam SM_BDF_UNCORR    = 1;
localparam SM_BDF_DECODED   = 8;

// GEOM and ECC_GEOM fields
localparam SM_GEOM_WORDS_LSB = 0;   // [14:0] word count
localparam SM_GEOM_WIDTH_LSB = 15;  // [21:15] data width
localparam SM_GEOM_TWO_PORT  = 22;
localparam SM_GEOM_LAT_LSB   = 23;  // [24:23] read latency
localparam SM_GEOM_FOLD_LSB  = 25;  // [27:25] log2 of the column fold
localparam SM_GEOM_MIRROR    = 28;
localparam SM_GEOM_ECC       = 29;
localparam SM_EGEOM_K_LSB   = 0;    // [6:0] data bits
localparam SM_EGEOM_C_LSB   = 8;    // [11:8] check bits
localparam SM_EGEOM_ECC     = 16;
// verilog_format: on
