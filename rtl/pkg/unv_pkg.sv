// Shared widths, codes, register offsets and structs of the controller.
package unv_pkg;

  // SIZES
  localparam int unsigned NQ_MAX = 129;  // admin plus 128 I/O queue pairs
  localparam int unsigned QID_W = 8;
  localparam int unsigned QSZ_W = 16;  // queue size and pointers
  localparam int unsigned CTX_MAX = 1024;
  localparam int unsigned CTX_W = 10;
  localparam int unsigned GEN_W = 4;  // reset generation
  localparam int unsigned VEC_W = 8;  // interrupt vector index
  localparam int unsigned NS_MAX = 32;
  localparam int unsigned NS_IDX_W = 5;
  localparam int unsigned NSID_W = 32;
  localparam int unsigned LBA_W = 64;
  localparam int unsigned NLB_W = 16;  // block count minus one

  // HOST AXI4 MASTER
  localparam int unsigned HADDR_W = 64;
  localparam int unsigned HDATA_W = 256;
  localparam int unsigned HSTRB_W = HDATA_W / 8;
  localparam int unsigned HID_W = 8;
  localparam int unsigned HBYTE_OFF_W = 5;  // byte lane within a beat
  localparam int unsigned XLEN_W = 13;  // request length in bytes, 1 to 4096

  // Read ID ranges; one write ID carries every host write
  localparam int unsigned DTAG_MAX = 128;
  localparam int unsigned DTAG_W = 7;
  localparam int unsigned FTAG_NUM = 32;
  localparam int unsigned FTAG_W = 5;
  localparam int unsigned LTAG_NUM = 32;
  localparam int unsigned LTAG_W = 5;
  localparam logic [HID_W-1:0] ARID_DATA_BASE = 8'h00;  // 0x00 to 0x7F
  localparam logic [HID_W-1:0] ARID_FETCH_BASE = 8'h80;  // 0x80 to 0x9F
  localparam logic [HID_W-1:0] ARID_LIST_BASE = 8'hA0;  // 0xA0 to 0xBF
  localparam logic [HID_W-1:0] AWID_ORDERED = 8'h00;

  // BAR0 AXI4 SLAVE
  localparam int unsigned BAR0_ADDR_W = 32;
  localparam int unsigned BAR0_DATA_W = 64;
  localparam int unsigned BAR0_STRB_W = BAR0_DATA_W / 8;
  localparam int unsigned BAR0_ID_W = 8;
  localparam int unsigned BAR0_SIZE_W = 17;  // 128 KiB decoded

  // FIRMWARE AXI4-LITE SLAVE
  localparam int unsigned FW_ADDR_W = 16;
  localparam int unsigned FW_DATA_W = 32;
  localparam int unsigned FW_STRB_W = FW_DATA_W / 8;

  // BUFFER
  localparam int unsigned CHUNK_BYTES = 4096;
  localparam int unsigned CHUNK_W = 5;  // up to 32 chunks
  localparam int unsigned WORD_BYTES = 32;
  localparam int unsigned WORD_OFF_W = 7;  // 128 words a chunk
  localparam int unsigned BUF_WADDR_W = CHUNK_W + WORD_OFF_W;
  localparam int unsigned BUF_BANKS = 4;
  localparam int unsigned PI_SLOTS = 8;  // 8-byte PI slots a chunk
  localparam int unsigned PI_WADDR_W = CHUNK_W + 1;  // two PI words a chunk
  localparam int unsigned BUF_DONE_W = 3;  // writes of one port that reach the RAM in a cycle
  localparam logic [CHUNK_W-1:0] FW_CHUNK = '0;  // held by firmware, outside both quotas
  localparam int unsigned BLK_IN_UNIT_W = 3;  // block index within a 4 KiB unit
  localparam int unsigned UNIT_W = 14;  // unit index within a command
  localparam int unsigned BLK_W = 17;  // block index within a command

  // FTL STREAMS
  localparam int unsigned PI_W = 64;  // guard, application tag, reference tag
  localparam int unsigned FTL_TUSER_W = PI_W + 2;
  localparam int unsigned TUSER_BLK_END = PI_W;
  localparam int unsigned TUSER_ABANDON = PI_W + 1;
  localparam int unsigned FTL_OPC_W = 3;
  localparam int unsigned STATUS_W = 15;  // DNR, M, CRD, SCT, SC

  // ENDPOINT CONTROL
  localparam int unsigned MSI_DATA_W = 16;
  localparam int unsigned MPS_W = 3;  // 128 << n bytes

  // BAR0 REGISTER OFFSETS
  localparam logic [BAR0_SIZE_W-1:0] BAR0_CAP = 17'h00000;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_VS = 17'h00008;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_INTMS = 17'h0000C;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_INTMC = 17'h00010;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_CC = 17'h00014;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_CSTS = 17'h0001C;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_NSSR = 17'h00020;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_AQA = 17'h00024;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_ASQ = 17'h00028;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_ACQ = 17'h00030;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_DB_BASE = 17'h01000;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_MSIX_TABLE = 17'h10000;
  localparam logic [BAR0_SIZE_W-1:0] BAR0_MSIX_PBA = 17'h11000;
  localparam int unsigned DSTRD_MAX = 5;  // doorbells must end below the MSI-X table
  localparam logic [31:0] NVME_VS_2_0 = 32'h0002_0000;
  localparam logic [31:0] NSSR_MAGIC = 32'h4E56_4D65;  // "NVMe"

  // CC and CSTS fields
  localparam int unsigned CC_EN = 0;
  localparam int unsigned CC_CSS_LSB = 4;
  localparam int unsigned CC_MPS_LSB = 7;
  localparam int unsigned CC_AMS_LSB = 11;
  localparam int unsigned CC_SHN_LSB = 14;
  localparam int unsigned CC_IOSQES_LSB = 16;
  localparam int unsigned CC_IOCQES_LSB = 20;
  localparam int unsigned CSTS_RDY = 0;
  localparam int unsigned CSTS_CFS = 1;
  localparam int unsigned CSTS_SHST_LSB = 2;
  localparam int unsigned CSTS_NSSRO = 4;

  typedef enum logic [2:0] {
    AMS_RR  = 3'b000,
    AMS_WRR = 3'b001
  } unv_ams_e;

  typedef enum logic [1:0] {
    SHST_NORMAL   = 2'b00,
    SHST_OCCURING = 2'b01,
    SHST_COMPLETE = 2'b10
  } unv_shst_e;

  // FIRMWARE REGISTER OFFSETS
  localparam logic [FW_ADDR_W-1:0] FW_VERSION = 16'h0000;
  localparam logic [FW_ADDR_W-1:0] FW_IRQ_STATUS = 16'h0004;
  localparam logic [FW_ADDR_W-1:0] FW_IRQ_ENABLE = 16'h0008;
  localparam logic [FW_ADDR_W-1:0] FW_CTRL = 16'h000C;
  localparam logic [FW_ADDR_W-1:0] FW_CC_MIRROR = 16'h0010;
  localparam logic [FW_ADDR_W-1:0] FW_CSTS_MIRROR = 16'h0014;
  localparam logic [FW_ADDR_W-1:0] FW_GEN = 16'h0018;
  localparam logic [FW_ADDR_W-1:0] FW_MBOX_STATUS = 16'h0020;
  localparam logic [FW_ADDR_W-1:0] FW_MBOX_POP = 16'h0024;
  localparam logic [FW_ADDR_W-1:0] FW_MBOX_HANDLE = 16'h0028;
  localparam logic [FW_ADDR_W-1:0] FW_MBOX_SQID = 16'h002C;
  localparam logic [FW_ADDR_W-1:0] FW_MBOX_SQE = 16'h0040;  // 16 dwords
  localparam logic [FW_ADDR_W-1:0] FW_CPL_HANDLE = 16'h0080;
  localparam logic [FW_ADDR_W-1:0] FW_CPL_DW0 = 16'h0084;
  localparam logic [FW_ADDR_W-1:0] FW_CPL_DW1 = 16'h0088;
  localparam logic [FW_ADDR_W-1:0] FW_CPL_STATUS = 16'h008C;
  localparam logic [FW_ADDR_W-1:0] FW_CPL_RESULT = 16'h0090;
  localparam logic [FW_ADDR_W-1:0] FW_XFER_HANDLE = 16'h00A0;
  localparam logic [FW_ADDR_W-1:0] FW_XFER_OFFSET = 16'h00A4;
  localparam logic [FW_ADDR_W-1:0] FW_XFER_LEN = 16'h00A8;
  localparam logic [FW_ADDR_W-1:0] FW_XFER_CTRL = 16'h00AC;
  localparam logic [FW_ADDR_W-1:0] FW_XFER_STATUS = 16'h00B0;
  localparam logic [FW_ADDR_W-1:0] FW_XFER_TOTAL = 16'h00B4;
  localparam logic [FW_ADDR_W-1:0] FW_QCFG_QID = 16'h00C0;
  localparam logic [FW_ADDR_W-1:0] FW_QCFG_BASE_LO = 16'h00C4;
  localparam logic [FW_ADDR_W-1:0] FW_QCFG_BASE_HI = 16'h00C8;
  localparam logic [FW_ADDR_W-1:0] FW_QCFG_SIZE = 16'h00CC;
  localparam logic [FW_ADDR_W-1:0] FW_QCFG_ATTR = 16'h00D0;
  localparam logic [FW_ADDR_W-1:0] FW_QCFG_CMD = 16'h00D4;
  localparam logic [FW_ADDR_W-1:0] FW_QCFG_STATUS = 16'h00D8;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_STATUS = 16'h00E0;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_POP = 16'h00E4;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_DATA0 = 16'h00E8;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_DATA1 = 16'h00EC;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_ARB = 16'h0100;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_MDTS = 16'h0104;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_COAL = 16'h0108;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_CD = 16'h0110;  // five words, a bit a vector
  localparam logic [FW_ADDR_W-1:0] FW_BUF_QUOTA = 16'h0130;
  localparam logic [FW_ADDR_W-1:0] FW_ERR_COUNT = 16'h0134;
  localparam logic [FW_ADDR_W-1:0] FW_ERR_ADDR_LO = 16'h0138;
  localparam logic [FW_ADDR_W-1:0] FW_ERR_ADDR_HI = 16'h013C;
  localparam logic [FW_ADDR_W-1:0] FW_BUILD = 16'h0140;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_NQ = 16'h0144;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_AEC = 16'h0148;
  localparam logic [FW_ADDR_W-1:0] FW_ERRLOG_STATUS = 16'h0150;
  localparam logic [FW_ADDR_W-1:0] FW_ERRLOG_POP = 16'h0154;
  localparam logic [FW_ADDR_W-1:0] FW_ERRLOG_ID = 16'h0158;
  localparam logic [FW_ADDR_W-1:0] FW_ERRLOG_STATUS_LOC = 16'h015C;
  localparam logic [FW_ADDR_W-1:0] FW_ERRLOG_LBA_LO = 16'h0160;
  localparam logic [FW_ADDR_W-1:0] FW_ERRLOG_LBA_HI = 16'h0164;
  localparam logic [FW_ADDR_W-1:0] FW_ERRLOG_NSID = 16'h0168;
  localparam logic [FW_ADDR_W-1:0] FW_ERRLOG_TOTAL = 16'h016C;
  localparam logic [FW_ADDR_W-1:0] FW_AEN_PENDING = 16'h0170;
  localparam logic [FW_ADDR_W-1:0] FW_AEN_DW0 = 16'h0174;
  localparam logic [FW_ADDR_W-1:0] FW_LBAF = 16'h0180;  // four read-only formats
  localparam logic [FW_ADDR_W-1:0] FW_NS_TABLE = 16'h0400;  // 16 bytes a namespace
  localparam logic [FW_ADDR_W-1:0] FW_WINDOW = 16'h1000;  // the firmware chunk, 4 KiB
  localparam logic [31:0] FW_VERSION_VALUE = 32'h0001_0000;

  // Register write with byte strobes
  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobes);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobes[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // Firmware interrupt causes
  localparam int unsigned FW_IRQ_MBOX = 0;
  localparam int unsigned FW_IRQ_EVENT = 1;
  localparam int unsigned FW_IRQ_XFER = 2;
  localparam int unsigned FW_IRQ_QCFG = 3;
  localparam int unsigned FW_IRQ_ERRLOG = 4;
  localparam int unsigned FW_IRQ_AEN = 5;

  // Queue configuration commands
  typedef enum logic [2:0] {
    QOP_NONE      = 3'd0,
    QOP_CREATE_SQ = 3'd1,
    QOP_CREATE_CQ = 3'd2,
    QOP_DELETE_SQ = 3'd3,
    QOP_DELETE_CQ = 3'd4
  } unv_qop_e;

  // Firmware events
  typedef enum logic [7:0] {
    EVT_NONE        = 8'd0,
    EVT_DB_SQ_TAIL  = 8'd1,   // tail at or beyond the SQ size
    EVT_DB_CQ_HEAD  = 8'd2,   // head beyond the entries posted
    EVT_DB_NO_QUEUE = 8'd3,   // doorbell of a queue that does not exist
    EVT_FETCH_ERR   = 8'd4,   // SQE read error, CSTS.CFS set
    EVT_HWRITE_ERR  = 8'd5,   // host write response error
    EVT_STALE       = 8'd6,   // firmware handle of an old generation
    EVT_CC_ENABLE   = 8'd7,
    EVT_CC_DISABLE  = 8'd8,
    EVT_SHUTDOWN    = 8'd9,
    EVT_NSSR        = 8'd10,
    EVT_FLR         = 8'd11,
    EVT_LIST_ERR    = 8'd12   // host read error on a PRP list
  } unv_evt_e;

  // OPCODES
  localparam logic [7:0] OPC_FLUSH = 8'h00;
  localparam logic [7:0] OPC_WRITE = 8'h01;
  localparam logic [7:0] OPC_READ = 8'h02;
  localparam logic [7:0] OPC_WRITE_UNCOR = 8'h04;
  localparam logic [7:0] OPC_COMPARE = 8'h05;
  localparam logic [7:0] OPC_WRITE_ZEROES = 8'h08;
  localparam logic [7:0] OPC_DSM = 8'h09;

  localparam logic [7:0] ADM_DELETE_SQ = 8'h00;
  localparam logic [7:0] ADM_CREATE_SQ = 8'h01;
  localparam logic [7:0] ADM_GET_LOG = 8'h02;
  localparam logic [7:0] ADM_DELETE_CQ = 8'h04;
  localparam logic [7:0] ADM_CREATE_CQ = 8'h05;
  localparam logic [7:0] ADM_IDENTIFY = 8'h06;
  localparam logic [7:0] ADM_ABORT = 8'h08;
  localparam logic [7:0] ADM_SET_FEAT = 8'h09;
  localparam logic [7:0] ADM_GET_FEAT = 8'h0A;
  localparam logic [7:0] ADM_AER = 8'h0C;

  typedef enum logic [FTL_OPC_W-1:0] {
    FTL_READ    = 3'd0,
    FTL_WRITE   = 3'd1,
    FTL_WZEROES = 3'd2,
    FTL_FLUSH   = 3'd3,
    FTL_COMPARE = 3'd4
  } unv_ftl_op_e;

  // STATUS CODES
  localparam logic [2:0] SCT_GENERIC = 3'h0;
  localparam logic [2:0] SCT_CMD_SPECIFIC = 3'h1;
  localparam logic [2:0] SCT_MEDIA = 3'h2;

  localparam logic [7:0] SC_SUCCESS = 8'h00;
  localparam logic [7:0] SC_INVALID_OPCODE = 8'h01;
  localparam logic [7:0] SC_INVALID_FIELD = 8'h02;
  localparam logic [7:0] SC_DATA_XFER_ERROR = 8'h04;
  localparam logic [7:0] SC_INTERNAL_ERROR = 8'h06;
  localparam logic [7:0] SC_ABORT_REQUESTED = 8'h07;
  localparam logic [7:0] SC_ABORT_SQ_DELETED = 8'h08;
  localparam logic [7:0] SC_FUSED_FAILED = 8'h09;
  localparam logic [7:0] SC_FUSED_MISSING = 8'h0A;
  localparam logic [7:0] SC_INVALID_NS = 8'h0B;
  localparam logic [7:0] SC_SGL_SEG_DESC = 8'h0D;
  localparam logic [7:0] SC_SGL_DESC_COUNT = 8'h0E;
  localparam logic [7:0] SC_SGL_DATA_LEN = 8'h0F;
  localparam logic [7:0] SC_SGL_META_LEN = 8'h10;
  localparam logic [7:0] SC_SGL_DESC_TYPE = 8'h11;
  localparam logic [7:0] SC_PRP_OFFSET = 8'h13;
  localparam logic [7:0] SC_LBA_RANGE = 8'h80;
  localparam logic [7:0] SC_GUARD_CHECK = 8'h82;
  localparam logic [7:0] SC_APPTAG_CHECK = 8'h83;
  localparam logic [7:0] SC_REFTAG_CHECK = 8'h84;
  localparam logic [7:0] SC_COMPARE_FAIL = 8'h85;
  localparam logic [7:0] SC_UNRECOVERED_READ = 8'h81;

  typedef struct packed {
    logic       dnr;
    logic       more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } unv_status_t;

  localparam unv_status_t STATUS_OK = '0;

  function automatic unv_status_t mk_status(input logic [2:0] sct, input logic [7:0] sc);
    unv_status_t status;
    status = '0;
    status.sct = sct;
    status.sc = sc;
    status.dnr = (sct != SCT_GENERIC) || (sc != SC_SUCCESS);
    return status;
  endfunction

  // SUBMISSION QUEUE ENTRY
  localparam int unsigned SQE_W = 512;
  localparam int unsigned CQE_W = 128;

  typedef logic [SQE_W-1:0] unv_sqe_t;

  function automatic logic [31:0] sqe_dw(input unv_sqe_t sqe, input int unsigned index);
    return sqe[index*32+:32];
  endfunction

  function automatic logic [7:0] sqe_opc(input unv_sqe_t sqe);
    return sqe[7:0];
  endfunction

  function automatic logic [1:0] sqe_fuse(input unv_sqe_t sqe);
    return sqe[9:8];
  endfunction

  function automatic logic [1:0] sqe_psdt(input unv_sqe_t sqe);
    return sqe[15:14];
  endfunction

  function automatic logic [15:0] sqe_cid(input unv_sqe_t sqe);
    return sqe[31:16];
  endfunction

  function automatic logic [31:0] sqe_nsid(input unv_sqe_t sqe);
    return sqe[63:32];
  endfunction

  function automatic logic [63:0] sqe_mptr(input unv_sqe_t sqe);
    return sqe[191:128];
  endfunction

  function automatic logic [63:0] sqe_prp1(input unv_sqe_t sqe);
    return sqe[255:192];
  endfunction

  function automatic logic [63:0] sqe_prp2(input unv_sqe_t sqe);
    return sqe[319:256];
  endfunction

  function automatic logic [63:0] sqe_slba(input unv_sqe_t sqe);
    return sqe[383:320];
  endfunction

  function automatic logic [15:0] sqe_nlb(input unv_sqe_t sqe);
    return sqe[399:384];
  endfunction

  function automatic logic [3:0] sqe_prinfo(input unv_sqe_t sqe);
    return sqe[413:410];
  endfunction

  function automatic logic sqe_fua(input unv_sqe_t sqe);
    return sqe[414];
  endfunction

  // COMPLETION QUEUE ENTRY
  typedef struct packed {
    unv_status_t status;
    logic        phase;
    logic [15:0] cid;
    logic [15:0] sqid;
    logic [15:0] sqhd;
    logic [31:0] dw1;
    logic [31:0] dw0;
  } unv_cqe_t;

  function automatic logic [CQE_W-1:0] cqe_bits(input unv_cqe_t cqe);
    return {cqe.status, cqe.phase, cqe.cid, cqe.sqid, cqe.sqhd, cqe.dw1, cqe.dw0};
  endfunction

  // NAMESPACE FORMAT
  typedef struct packed {
    logic        active;
    logic        lba4k;   // 4096 B blocks, else 512 B
    logic        ms8;     // 8 bytes of metadata a block
    logic        ext;     // metadata inline with the data (extended LBA)
    logic [1:0]  pit;     // protection type, 0 for none
    logic [63:0] nsze;    // size in blocks
  } unv_nsfmt_t;

  // Protection information handling of one command
  typedef struct packed {
    logic [1:0]  pit;
    logic        pract;
    logic [2:0]  prchk;    // guard, application tag, reference tag
    logic [15:0] apptag;
    logic [15:0] appmask;
    logic [31:0] reftag;   // expected reference tag of the first block
  } unv_picfg_t;

  // Host data layout of one command, as the segment walker needs it
  typedef struct packed {
    logic        lba4k;
    logic        ms8;
    logic        ext;
    logic        pi_xfer;  // PI bytes cross the host link
    logic        sgl;      // DPTR holds the first descriptor of an SGL
    logic        msgl;     // MPTR points to a metadata SGL segment
    logic [63:0] mptr;     // separate metadata, contiguous unless msgl
  } unv_layout_t;

  // Kinds of a walked SGL descriptor
  typedef enum logic [1:0] {
    XD_DATA   = 2'd0,
    XD_BUCKET = 2'd1,
    XD_MARK   = 2'd2   // the walk fails here, status in the address field
  } unv_xdesc_e;

  // Segment targets
  typedef enum logic [1:0] {
    SEG_DATA    = 2'd0,
    SEG_PI      = 2'd1,
    SEG_DISCARD = 2'd2
  } unv_seg_target_e;

  typedef enum logic {
    DIR_H2C = 1'b0,  // host to controller: write-direction data
    DIR_C2H = 1'b1   // controller to host: read-direction data
  } unv_dir_e;

  // Segment request as it crosses from the command unit to the translation unit
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    unv_dir_e           dir;
    logic               first;
    logic [CHUNK_W-1:0] chunk;
    logic [31:0]        byte_off;
    logic [XLEN_W-1:0]  nbytes;
    logic [31:0]        total_bytes;
    logic [HADDR_W-1:0] prp1;
    logic [HADDR_W-1:0] prp2;
    unv_layout_t        layout;
  } unv_xreq_t;

  // Segment request inside unv_xlat, with the offset sums made at its port
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    unv_dir_e           dir;
    logic               first;
    logic [CHUNK_W-1:0] chunk;
    logic [11:0]        byte_off;    // offset in the request's first 4 KiB
    logic [XLEN_W-1:0]  nbytes;
    logic [HADDR_W-1:0] prp1;
    logic [HADDR_W-1:0] prp2;
    unv_layout_t        layout;
    logic [31:0]        blk_first;
    logic [32:0]        lin;         // host linear offset, PI bytes counted in extended LBA
    logic [12:0]        host_len;
    logic [32:0]        total_host;
    logic [32:0]        pi_low;      // separate metadata: MPTR low word plus the block's offset
  } unv_xlat_req_t;

  // FTL command
  typedef struct packed {
    logic [CTX_W-1:0]  tag;
    logic [NSID_W-1:0] nsid;
    logic [LBA_W-1:0]  slba;
    logic [NLB_W-1:0]  nlb;
    unv_ftl_op_e       opc;
    logic              fua;
    logic              pi;    // the data streams carry PI tuples
  } unv_ftl_cmd_t;

  // Completion request to the CQ path
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [QID_W-1:0] sqid;
    logic [15:0]      cid;
    unv_status_t      status;
    logic [31:0]      dw0;
    logic [31:0]      dw1;
  } unv_cplreq_t;

  // Firmware handle: reset generation and context
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [CTX_W-1:0] ctx;
  } unv_handle_t;

endpackage
