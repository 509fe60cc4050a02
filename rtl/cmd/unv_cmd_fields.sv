// Field decode of one SQE: the FTL command, data layout, PI settings and the decode checks.
module unv_cmd_fields
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN  = 1'b1
) (
    input  unv_sqe_t                  entry,
    input  logic                      io,           // from an I/O SQ
    input  logic         [       3:0] mdts,
    input  unv_nsfmt_t   [NS_MAX-1:0] ns,
    output unv_cmd_dec_t              fields,       // identity, fuse and status left to the caller
    output logic                      is_read,
    output logic                      to_firmware,
    output unv_status_t               own_status,
    output logic         [      15:0] own_errloc
);

  localparam logic [NSID_W-1:0] NsidAll = '1;

  logic [7:0] opcode;
  logic [NSID_W-1:0] nsid;
  logic [NLB_W-1:0] nlb;
  logic [3:0] prinfo;
  logic is_write;
  logic is_compare;
  logic is_flush;
  logic is_wzeroes;
  logic has_data;
  logic nsid_in_table;
  logic [NS_IDX_W-1:0] ns_index;
  unv_nsfmt_t fmt;
  logic ns_ok;
  logic [NLB_W:0] blocks;
  logic [4:0] limit_shift;
  logic mdts_fail;
  logic psdt_fail;
  logic prinfo_fail;
  logic pi_on;
  logic [31:0] ref_base;

  assign opcode = sqe_opc(entry);
  assign nsid = sqe_nsid(entry);
  assign nlb = sqe_nlb(entry);
  assign prinfo = sqe_prinfo(entry);

  assign is_read = (opcode == OPC_READ);
  assign is_write = (opcode == OPC_WRITE);
  assign is_compare = (opcode == OPC_COMPARE);
  assign is_flush = (opcode == OPC_FLUSH);
  assign is_wzeroes = (opcode == OPC_WRITE_ZEROES);
  assign has_data = is_read || is_write || is_compare;
  assign to_firmware = !io || !(has_data || is_flush || is_wzeroes);

  assign nsid_in_table = (nsid != '0) && (nsid <= NSID_W'(NS_MAX));
  assign ns_index = NS_IDX_W'(nsid - NSID_W'(1));
  assign fmt = ns[ns_index];
  assign ns_ok = (nsid_in_table && fmt.active) || (is_flush && nsid == NsidAll);
  assign pi_on = PI_EN && (fmt.pit != 2'd0);

  // MDTS is in 4 KiB pages; 512 B formats get eight blocks a page
  assign blocks = {1'b0, nlb} + (NLB_W + 1)'(1);
  assign limit_shift = {1'b0, mdts} + (fmt.lba4k ? 5'd0 : 5'd3);
  assign mdts_fail = has_data && (mdts != 4'd0) && (32'(blocks) > (32'd1 << limit_shift));
  // PSDT 01b and 10b take SGLs where they are built, 11b is reserved
  assign psdt_fail = has_data && ((sqe_psdt(
      entry
  ) == 2'b11) || (!SGL_EN && sqe_psdt(
      entry
  ) != 2'b00));

  // A PI type needs the metadata, type 3 has no reference tag to check, and a build
  // without PI takes no metadata, PI type or PRINFO
  assign prinfo_fail = (has_data || is_wzeroes) &&
      (((fmt.pit != 2'd0) && !fmt.ms8) || ((fmt.pit == 2'd3) && prinfo[0]) ||
       (!PI_EN && (fmt.ms8 || (fmt.pit != 2'd0) || (prinfo != 4'd0))));

  always_comb begin
    own_status = STATUS_OK;
    own_errloc = ERRLOC_NONE;
    if (!ns_ok) begin
      own_status = mk_status(SCT_GENERIC, SC_INVALID_NS);
      own_errloc = ERRLOC_NSID;
    end else if (psdt_fail || prinfo_fail || mdts_fail) begin
      own_status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
      own_errloc = psdt_fail ? ERRLOC_PSDT : (prinfo_fail ? ERRLOC_PRINFO : ERRLOC_NLB);
    end
  end

  // Type 1 tags follow the LBA, types 2 and 3 start from CDW14
  assign ref_base = (fmt.pit == 2'd1) ? sqe_slba(entry) [31:0] : sqe_dw(entry, 14);

  always_comb begin
    fields = '0;
    fields.nsid = nsid;
    fields.slba = sqe_slba(entry);
    fields.nlb = nlb;
    fields.fua = sqe_fua(entry) && !is_flush;
    fields.pi_en = PI_EN && fmt.ms8 && !is_flush;
    fields.lba4k = fmt.lba4k;
    fields.wdata = is_write || is_compare;
    if (is_read) begin
      fields.opc = FTL_READ;
    end else if (is_write) begin
      fields.opc = FTL_WRITE;
    end else if (is_wzeroes) begin
      fields.opc = FTL_WZEROES;
    end else if (is_compare) begin
      fields.opc = FTL_COMPARE;
    end else begin
      fields.opc = FTL_FLUSH;
    end
    fields.picfg.pit = pi_on ? fmt.pit : 2'd0;
    fields.picfg.pract = pi_on && prinfo[3];
    fields.picfg.prchk = pi_on ? prinfo[2:0] : 3'd0;
    fields.picfg.apptag = sqe_dw(entry, 15) [15:0];
    fields.picfg.appmask = sqe_dw(entry, 15) [31:16];
    fields.picfg.reftag = ref_base;
    fields.data.prp1 = sqe_prp1(entry);
    fields.data.prp2 = sqe_prp2(entry);
    fields.data.layout.lba4k = fmt.lba4k;
    fields.data.layout.ms8 = fmt.ms8;
    fields.data.layout.ext = fmt.ext;
    fields.data.layout.pi_xfer = fmt.ms8 && !(pi_on && prinfo[3]);
    fields.data.layout.sgl = SGL_EN && (sqe_psdt(entry) != 2'b00);
    fields.data.layout.msgl = SGL_EN && (sqe_psdt(entry) == 2'b10);
    fields.data.layout.mptr = sqe_mptr(entry);
    fields.data.total_bytes = fmt.lba4k ? (32'(blocks) << 12) : (32'(blocks) << 9);
    fields.data.nlb = nlb;
    fields.range_check = !is_flush;
    fields.nsze = fmt.nsze;
    // Firmware transfers move data bytes alone, through an SGL only for I/O commands
    if (to_firmware) begin
      fields.data.layout = '0;
      fields.data.layout.sgl = SGL_EN && io && (sqe_psdt(entry) inside {2'b01, 2'b10});
      fields.data.total_bytes = '0;
    end
  end

endmodule
