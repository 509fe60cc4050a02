// Data-side reference model: SGL lists in host memory, metadata layouts and PI tuples.
package unv_tb_data_pkg;
  import unv_pkg::*;
  import unv_tb_pkg::*;

  // SGL DESCRIPTORS
  localparam bit [3:0] SGL_DATA = 4'h0;
  localparam bit [3:0] SGL_BUCKET = 4'h1;
  localparam bit [3:0] SGL_SEGMENT = 4'h2;
  localparam bit [3:0] SGL_LAST = 4'h3;
  localparam int unsigned SGL_DESC_BYTES = 16;

  // PRINFO bits in CDW12
  localparam int unsigned PRCHK_REF = 0;
  localparam int unsigned PRCHK_APP = 1;
  localparam int unsigned PRCHK_GUARD = 2;

  localparam int unsigned PI_BYTES = 8;

  // PI TUPLES
  // A tuple is {guard, application tag, reference tag}, which is also its TUSER value
  function automatic bit [63:0] make_tuple(bit [15:0] guard, bit [15:0] app_tag,
                                           bit [31:0] ref_tag);
    return {guard, app_tag, ref_tag};
  endfunction

  // Host memory holds the tuple big-endian, so host byte 0 is the guard's high byte
  function automatic bit [7:0] tuple_host_byte(bit [63:0] tuple, int unsigned index);
    return tuple[63-8*index-:8];
  endfunction

  function automatic bit [15:0] block_guard(unv_tb_media media, int unsigned nsid, bit [63:0] lba,
                                            int unsigned size);
    byte_q_t data;
    for (int unsigned offset = 0; offset < size; offset++)
      data.push_back(media.read8(nsid, lba, offset));
    return crc16_t10dif(data);
  endfunction

  // The media keeps a block's tuple after its data in TUSER byte order
  function automatic bit [63:0] media_tuple(unv_tb_media media, int unsigned nsid, bit [63:0] lba,
                                            int unsigned size);
    bit [63:0] tuple;
    for (int i = 0; i < PI_BYTES; i++) tuple[8*i+:8] = media.read8(nsid, lba, size + i);
    return tuple;
  endfunction

  function automatic void put_media_tuple(unv_tb_media media, int unsigned nsid, bit [63:0] lba,
                                          int unsigned size, bit [63:0] tuple);
    for (int i = 0; i < PI_BYTES; i++) media.write8(nsid, lba, size + i, tuple[8*i+:8]);
  endfunction

  // ONE SGL ELEMENT: a data block or bit bucket in transfer order
  class unv_tb_sgl_elem;
    bit [3:0] kind;
    bit [63:0] addr;
    int unsigned length;

    function new(bit [3:0] kind_in = SGL_DATA, int unsigned length_in = 0);
      kind = kind_in;
      length = length_in;
    endfunction
  endclass

  // Fault put into a built SGL
  typedef enum int {
    SGL_OK,
    SGL_BAD_TYPE,  // a data descriptor with a reserved type
    SGL_BAD_SUBTYPE,  // a data descriptor with the offset subtype
    SGL_SEGMENT_IN_LAST,  // a segment descriptor inside the last segment
    SGL_SEGMENT_NOT_LAST,  // a segment descriptor before the end of its segment
    SGL_EMPTY_SEGMENT,  // a segment descriptor of length zero
    SGL_ODD_SEGMENT,  // a segment length that is not a multiple of 16
    SGL_SHORT,  // the data descriptors are shorter than the transfer
    SGL_META_SHORT  // the metadata SGL is shorter than the metadata
  } unv_tb_sgl_fault_e;

  // ONE DATA COMMAND AS THE HOST BUILDS IT
  class unv_tb_xfer;
    bit [7:0] opcode = OPC_READ;
    int unsigned nsid = 1;
    bit [63:0] slba;
    int unsigned blocks = 1;

    // protection
    bit pract;
    bit [2:0] prchk;
    bit [31:0] ilbrt;
    bit [15:0] lbat;
    bit [15:0] lbatm;

    // PRP placement
    int unsigned first_offset;
    int unsigned list_offset;

    // SGL placement: elements, and how many elements each segment holds. No segment
    // counts means a single data descriptor in the SQE.
    bit use_sgl;
    unv_tb_sgl_elem elems[$];
    int unsigned segment_elems[$];
    unv_tb_sgl_fault_e sgl_fault = SGL_OK;
    bit elems_page_aligned;  // data elements start on a page, else at a random offset
    bit [63:0] segment_addr[$];  // where each segment was placed
    bit [63:0] list_pages[$];  // pages of the segments and of a metadata SGL

    // separate metadata: a buffer at MPTR, or with meta_sgl a one-descriptor SGL at MPTR
    bit [63:0] mptr;
    int unsigned mptr_offset = 8;
    bit meta_sgl;

    // host stream: the bytes the host side of the transfer holds in order, with PI
    int unsigned stream_bytes;
  endclass

  // BUILDER AND PREDICTOR
  class unv_tb_data_model;
    unv_tb_model model;

    function new(unv_tb_model model_in);
      model = model_in;
    endfunction

    function unv_tb_ns ns(int unsigned nsid);
      return model.ns[nsid];
    endfunction

    function bit has_pi(int unsigned nsid);
      return ns(nsid).ms8 && ns(nsid).pit != 0;
    endfunction

    // PI bytes cross the link unless PRACT strips or inserts them
    function bit pi_on_link(unv_tb_xfer xfer);
      return ns(xfer.nsid).ms8 && !(xfer.pract && has_pi(xfer.nsid));
    endfunction

    function int unsigned host_block_bytes(unv_tb_xfer xfer);
      return ns(xfer.nsid).block_bytes() + ((pi_on_link(xfer) && ns(xfer.nsid).ext) ? PI_BYTES : 0);
    endfunction

    function bit separate_metadata(unv_tb_xfer xfer);
      return pi_on_link(xfer) && !ns(xfer.nsid).ext;
    endfunction

    // Reference tag of block index in a command, as checked on a read or written by PRACT
    function bit [31:0] expected_ref(unv_tb_xfer xfer, int unsigned index);
      case (ns(xfer.nsid).pit)
        2'd1: return xfer.slba[31:0] + index;
        2'd2: return xfer.ilbrt + index;
        default: return xfer.ilbrt;
      endcase
    endfunction

    // Status of one block's tuple under the command's checks, zero when it passes
    function bit [14:0] check_tuple(unv_tb_xfer xfer, int unsigned index, bit [15:0] guard,
                                    bit [63:0] tuple);
      bit [1:0] pit;
      pit = ns(xfer.nsid).pit;
      // escape values turn every check of the block off
      if (pit != 2'd3 && tuple[47:32] == 16'hFFFF) return '0;
      if (pit == 2'd3 && tuple[47:32] == 16'hFFFF && tuple[31:0] == 32'hFFFF_FFFF) return '0;
      if (xfer.prchk[PRCHK_GUARD] && tuple[63:48] != guard)
        return {1'b1, 1'b0, 2'b00, SCT_MEDIA, SC_GUARD_CHECK};
      if (xfer.prchk[PRCHK_APP] && ((tuple[47:32] ^ xfer.lbat) & xfer.lbatm) != 0)
        return {1'b1, 1'b0, 2'b00, SCT_MEDIA, SC_APPTAG_CHECK};
      if (xfer.prchk[PRCHK_REF] && pit != 2'd3 && tuple[31:0] != expected_ref(xfer, index))
        return {1'b1, 1'b0, 2'b00, SCT_MEDIA, SC_REFTAG_CHECK};
      return '0;
    endfunction

    // MEDIA PRELOAD
    // Gives blocks valid tuples in both the FTL media and the expected media, so reads see
    // protected data. app_tag and ref_base set the tags, ref_step 0 keeps the reference tag.
    function void preload_pi(int unsigned nsid, bit [63:0] lba, int unsigned count,
                             bit [15:0] app_tag, bit [31:0] ref_base, bit ref_step = 1'b1);
      int unsigned size;
      size = ns(nsid).block_bytes();
      for (int unsigned block = 0; block < count; block++) begin
        bit [63:0] tuple;
        tuple = make_tuple(block_guard(model.expected_media, nsid, lba + block, size), app_tag,
                           ref_base + (ref_step ? block : 0));
        put_media_tuple(model.expected_media, nsid, lba + block, size, tuple);
        put_media_tuple(model.ftl_media, nsid, lba + block, size, tuple);
      end
    endfunction

    // Changes one block's stored tuple in both medias, for a read that must fail its check
    function void corrupt_media_tuple(int unsigned nsid, bit [63:0] lba, bit [63:0] flip);
      int unsigned size;
      bit [63:0] tuple;
      size = ns(nsid).block_bytes();
      tuple = media_tuple(model.expected_media, nsid, lba, size) ^ flip;
      put_media_tuple(model.expected_media, nsid, lba, size, tuple);
      put_media_tuple(model.ftl_media, nsid, lba, size, tuple);
    endfunction

    // SGL PLACEMENT
    // Places every data element at its own address, then writes the segments
    function void place_elements(unv_tb_xfer xfer);
      foreach (xfer.elems[i]) begin
        int unsigned pages;
        int unsigned offset;
        if (xfer.elems[i].kind != SGL_DATA) continue;
        offset = xfer.elems_page_aligned ? 0 : $urandom_range(0, PAGE_BYTES - 1);
        pages = (offset + xfer.elems[i].length + PAGE_BYTES - 1) / PAGE_BYTES + 1;
        xfer.elems[i].addr = model.alloc_pages(pages) + offset;
      end
    endfunction

    static function bit [127:0] descriptor(bit [63:0] addr, bit [31:0] length, bit [3:0] kind,
                                           bit [3:0] subtype = 4'h0);
      return {kind, subtype, 24'd0, length, addr};
    endfunction

    function void write_descriptor(bit [63:0] addr, bit [127:0] value);
      for (int i = 0; i < SGL_DESC_BYTES; i++) model.host.write8(addr + i, value[8*i+:8]);
    endfunction

    function bit [127:0] element_descriptor(unv_tb_xfer xfer, int unsigned index);
      unv_tb_sgl_elem elem;
      elem = xfer.elems[index];
      return descriptor(elem.kind == SGL_DATA ? elem.addr : 64'd0, elem.length, elem.kind);
    endfunction

    // Returns SGL1 for the SQE. Segment k holds segment_elems[k] elements and, unless it is
    // the last, a pointer to segment k + 1 (Last Segment when k + 1 is the last).
    function bit [127:0] build_sgl(unv_tb_xfer xfer);
      int unsigned segments;
      int unsigned first[$];
      int unsigned count[$];
      bit [127:0] pointer;
      int unsigned next_elem;
      int unsigned fault_segment;

      place_elements(xfer);
      xfer.list_pages.delete();
      segments = xfer.segment_elems.size();
      if (segments == 0) return element_descriptor(xfer, 0);

      next_elem = 0;
      for (int unsigned k = 0; k < segments; k++) begin
        first.push_back(next_elem);
        count.push_back(xfer.segment_elems[k] + (k + 1 < segments ? 1 : 0));
        next_elem += xfer.segment_elems[k];
      end

      // segments may straddle a page boundary
      xfer.segment_addr.delete();
      for (int unsigned k = 0; k < segments; k++) begin
        bit [63:0] pages;
        pages = model.alloc_pages(2);
        xfer.list_pages.push_back(pages);
        xfer.list_pages.push_back(pages + PAGE_BYTES);
        xfer.segment_addr.push_back(pages + 16 * $urandom_range(0, 255));
      end

      for (int unsigned k = 0; k < segments; k++) begin
        bit [63:0] base;
        base = xfer.segment_addr[k];
        for (int unsigned j = 0; j < xfer.segment_elems[k]; j++)
          write_descriptor(base + SGL_DESC_BYTES * j, element_descriptor(xfer, first[k] + j));
        if (k + 1 < segments)
          write_descriptor(base + SGL_DESC_BYTES * xfer.segment_elems[k],
                           descriptor(xfer.segment_addr[k+1], SGL_DESC_BYTES * count[k+1],
                                      (k + 2 == segments) ? SGL_LAST : SGL_SEGMENT));
      end

      pointer = descriptor(xfer.segment_addr[0], SGL_DESC_BYTES * count[0],
                           segments == 1 ? SGL_LAST : SGL_SEGMENT);

      // FAULTS
      fault_segment = segments - 1;
      case (xfer.sgl_fault)
        SGL_BAD_TYPE:
          write_descriptor(xfer.segment_addr[fault_segment],
                           descriptor(xfer.elems[first[fault_segment]].addr,
                                      xfer.elems[first[fault_segment]].length, 4'hE));
        SGL_BAD_SUBTYPE:
          write_descriptor(xfer.segment_addr[fault_segment],
                           descriptor(xfer.elems[first[fault_segment]].addr,
                                      xfer.elems[first[fault_segment]].length, SGL_DATA, 4'h1));
        SGL_SEGMENT_IN_LAST: begin
          // the last segment's first element becomes a pointer to a spare segment
          bit [63:0] spare;
          spare = model.alloc_pages(1);
          xfer.list_pages.push_back(spare);
          write_descriptor(spare, element_descriptor(xfer, first[fault_segment]));
          write_descriptor(xfer.segment_addr[fault_segment],
                           descriptor(spare, SGL_DESC_BYTES, SGL_SEGMENT));
        end
        SGL_SEGMENT_NOT_LAST: begin
          // a pointer placed as the first descriptor of a segment that holds more after it
          bit [63:0] spare;
          spare = model.alloc_pages(1);
          xfer.list_pages.push_back(spare);
          write_descriptor(spare, element_descriptor(xfer, first[0]));
          write_descriptor(xfer.segment_addr[0], descriptor(spare, SGL_DESC_BYTES, SGL_SEGMENT));
        end
        SGL_EMPTY_SEGMENT: pointer = descriptor(xfer.segment_addr[0], 0, pointer[127:124]);
        SGL_ODD_SEGMENT:
          pointer = descriptor(xfer.segment_addr[0], SGL_DESC_BYTES * count[0] - 8,
                               pointer[127:124]);
        default: ;
      endcase
      return pointer;
    endfunction

    // HOST STREAM MAPPING
    // Ranges of host memory in stream order. Bit bucket bytes are skipped, and their stream
    // spans go in skip_first and skip_length.
    function void stream_ranges(unv_tb_xfer xfer, unv_tb_cmd cmd);
      foreach (xfer.elems[i]) begin
        if (xfer.elems[i].kind == SGL_DATA) begin
          unv_tb_range range;
          range = new(xfer.elems[i].addr, xfer.elems[i].length);
          cmd.ranges.push_back(range);
        end
      end
    endfunction

    function void bucket_spans(unv_tb_xfer xfer, ref int unsigned skip_first[$],
                               ref int unsigned skip_length[$]);
      int unsigned position;
      position = 0;
      skip_first.delete();
      skip_length.delete();
      if (!xfer.use_sgl || xfer.opcode != OPC_READ) return;
      foreach (xfer.elems[i]) begin
        if (xfer.elems[i].kind != SGL_DATA) begin
          skip_first.push_back(position);
          skip_length.push_back(xfer.elems[i].length);
        end
        position += xfer.elems[i].length;
      end
    endfunction

    // Index of a stream byte in the command's ranges, -1 for a bit bucket byte
    static function int range_index(int unsigned position, ref int unsigned skip_first[$],
                                    ref int unsigned skip_length[$]);
      int unsigned below;
      below = 0;
      foreach (skip_first[i]) begin
        if (position >= skip_first[i] && position < skip_first[i] + skip_length[i]) return -1;
        if (position >= skip_first[i] + skip_length[i]) below += skip_length[i];
      end
      return position - below;
    endfunction

    // Host address of every byte, in the order of the command's ranges
    function void range_addresses(unv_tb_cmd cmd, ref bit [63:0] addrs[$]);
      addrs.delete();
      foreach (cmd.ranges[i])
        for (int unsigned j = 0; j < cmd.ranges[i].length; j++)
          addrs.push_back(cmd.ranges[i].addr + j);
    endfunction

    // Position in the range addresses of byte index of a block's tuple
    function int tuple_index(unv_tb_xfer xfer, int unsigned address_count, int unsigned block,
                             int unsigned index, ref int unsigned skip_first[$],
                             ref int unsigned skip_length[$]);
      if (separate_metadata(xfer))
        return address_count - xfer.blocks * PI_BYTES + block * PI_BYTES + index;
      return range_index(block * host_block_bytes(xfer) + ns(xfer.nsid).block_bytes() + index,
                         skip_first, skip_length);
    endfunction

    function bit [63:0] tuple_address(unv_tb_xfer xfer, unv_tb_cmd cmd, int unsigned block,
                                      int unsigned index);
      bit [63:0] addrs[$];
      int unsigned skip_first[$];
      int unsigned skip_length[$];
      range_addresses(cmd, addrs);
      bucket_spans(xfer, skip_first, skip_length);
      return addrs[tuple_index(xfer, addrs.size(), block, index, skip_first, skip_length)];
    endfunction

    // Block data of a write as the host holds it
    function void source_block(unv_tb_xfer xfer, int unsigned block, ref bit [63:0] addrs[$],
                               ref int unsigned skip_first[$], ref int unsigned skip_length[$],
                               ref byte_q_t data);
      int unsigned size;
      int unsigned host_block;
      size = ns(xfer.nsid).block_bytes();
      host_block = host_block_bytes(xfer);
      data.delete();
      for (int unsigned offset = 0; offset < size; offset++) begin
        int index;
        index = range_index(block * host_block + offset, skip_first, skip_length);
        data.push_back(index < 0 ? 8'h00 : model.host.read8(addrs[index]));
      end
    endfunction

    function void fill_write_source(unv_tb_xfer xfer, unv_tb_cmd cmd);
      bit [63:0] addrs[$];
      int unsigned skip_first[$];
      int unsigned skip_length[$];
      range_addresses(cmd, addrs);
      bucket_spans(xfer, skip_first, skip_length);
      foreach (addrs[i]) model.host.write8(addrs[i], 8'($urandom));
      if (!pi_on_link(xfer) || !has_pi(xfer.nsid)) return;
      for (int unsigned block = 0; block < xfer.blocks; block++) begin
        byte_q_t data;
        bit [63:0] tuple;
        source_block(xfer, block, addrs, skip_first, skip_length, data);
        tuple = make_tuple(crc16_t10dif(data), xfer.lbat, expected_ref(xfer, block));
        for (int i = 0; i < PI_BYTES; i++) begin
          int index;
          index = tuple_index(xfer, addrs.size(), block, i, skip_first, skip_length);
          if (index >= 0) model.host.write8(addrs[index], tuple_host_byte(tuple, i));
        end
      end
    endfunction

    // SQE
    function bit [511:0] make_sqe(unv_tb_xfer xfer, unv_tb_cmd cmd, bit [63:0] prp1,
                                  bit [63:0] prp2, bit [127:0] sgl1);
      bit [511:0] sqe;
      sqe = unv_tb_model::sqe_io(xfer.opcode, cmd.cid, xfer.nsid, prp1, prp2, xfer.slba,
                                 16'(xfer.blocks - 1));
      if (xfer.use_sgl) begin
        sqe[15:14] = xfer.meta_sgl ? 2'b10 : 2'b01;
        sqe[319:192] = sgl1;
      end
      sqe[191:128] = xfer.mptr;
      sqe[413:410] = {xfer.pract, xfer.prchk};
      sqe[479:448] = xfer.ilbrt;
      sqe[511:480] = {xfer.lbatm, xfer.lbat};
      return sqe;
    endfunction

    // BUILD ONE COMMAND
    // Builds host memory for the command (buffers, SGL, metadata) and fills a write's source
    // with data and valid tuples. A test may then spoil host memory or the media and predict.
    function void build(unv_tb_xfer xfer, unv_tb_cmd cmd);
      int unsigned size;
      int unsigned host_block;
      int unsigned data_length;
      int unsigned meta_length;
      bit [63:0] prp1;
      bit [63:0] prp2;
      bit [127:0] sgl1;

      size = ns(xfer.nsid).block_bytes();
      host_block = host_block_bytes(xfer);
      data_length = xfer.blocks * host_block;
      meta_length = separate_metadata(xfer) ? xfer.blocks * PI_BYTES : 0;
      xfer.stream_bytes = data_length;
      xfer.list_pages.delete();
      prp1 = '0;
      prp2 = '0;
      sgl1 = '0;
      cmd.ranges.delete();

      if (xfer.use_sgl) begin
        sgl1 = build_sgl(xfer);
        stream_ranges(xfer, cmd);
      end else
        model.build_prp(cmd, data_length, xfer.first_offset, xfer.list_offset, prp1, prp2);

      // separate metadata goes after the data ranges in the command's range list
      if (meta_length != 0) begin
        unv_tb_range range;
        bit [63:0] buffer;
        buffer = model.alloc_pages((xfer.mptr_offset + meta_length) / PAGE_BYTES + 1) +
            xfer.mptr_offset;
        range = new(buffer, meta_length);
        cmd.ranges.push_back(range);
        xfer.mptr = buffer;
        if (xfer.meta_sgl) begin
          xfer.mptr = model.alloc_pages(1) + 16 * $urandom_range(0, 255);
          xfer.list_pages.push_back(xfer.mptr & ~64'(PAGE_BYTES - 1));
          write_descriptor(xfer.mptr, descriptor(buffer, meta_length -
                                                 (xfer.sgl_fault == SGL_META_SHORT ? 8 : 0),
                                                 SGL_DATA));
        end
      end

      // write source: random data and valid tuples
      if (xfer.opcode == OPC_WRITE) fill_write_source(xfer, cmd);
      if (xfer.opcode == OPC_READ) model.poison(cmd);

      cmd.sqe = make_sqe(xfer, cmd, prp1, prp2, sgl1);
      foreach (xfer.list_pages[i]) cmd.list_pages.push_back(xfer.list_pages[i]);
      cmd.nsid = xfer.nsid;
      cmd.slba = xfer.slba;
      cmd.blocks = xfer.blocks;
    endfunction

    // PREDICTION
    // Called after build and after any fault is put into host memory or the media
    function void predict(unv_tb_xfer xfer, unv_tb_cmd cmd);
      bit [63:0] addrs[$];
      int unsigned skip_first[$];
      int unsigned skip_length[$];
      int unsigned size;
      int unsigned sgl_bytes;

      size = ns(xfer.nsid).block_bytes();
      cmd.status = '0;
      cmd.status_mask = 15'h7FFF;
      cmd.dw0 = '0;
      cmd.dw1 = '0;
      cmd.to_host = (xfer.opcode == OPC_READ);
      cmd.data.delete();
      range_addresses(cmd, addrs);
      bucket_spans(xfer, skip_first, skip_length);

      // checks before any transfer
      if (xfer.nsid == 0 || xfer.nsid > NS_MAX || !ns(xfer.nsid).active) begin
        model.controller_error(cmd, SCT_GENERIC, SC_INVALID_NS);
        return;
      end
      if (model.mdts_bytes != 0 && xfer.blocks * size > model.mdts_bytes) begin
        model.controller_error(cmd, SCT_GENERIC, SC_INVALID_FIELD);
        return;
      end
      // type 3 has no reference tag to check, so asking for that check is not valid
      if (has_pi(xfer.nsid) && ns(xfer.nsid).pit == 2'd3 && xfer.prchk[PRCHK_REF]) begin
        model.controller_error(cmd, SCT_GENERIC, SC_INVALID_FIELD);
        if (xfer.opcode == OPC_WRITE) forget(xfer);
        return;
      end
      if (xfer.slba + xfer.blocks > ns(xfer.nsid).nsze) begin
        model.controller_error(cmd, SCT_GENERIC, SC_LBA_RANGE);
        return;
      end

      // SGL faults end the command with the base specification's status for each
      case (xfer.sgl_fault)
        SGL_BAD_TYPE, SGL_BAD_SUBTYPE: model.controller_error(cmd, SCT_GENERIC, SC_SGL_DESC_TYPE);
        SGL_SEGMENT_IN_LAST, SGL_EMPTY_SEGMENT, SGL_ODD_SEGMENT:
          model.controller_error(cmd, SCT_GENERIC, SC_SGL_SEG_DESC);
        SGL_SEGMENT_NOT_LAST: model.controller_error(cmd, SCT_GENERIC, SC_SGL_DESC_COUNT);
        SGL_META_SHORT: model.controller_error(cmd, SCT_GENERIC, SC_SGL_META_LEN);
        default: ;
      endcase
      if (xfer.sgl_fault != SGL_OK && xfer.sgl_fault != SGL_SHORT) begin
        if (xfer.opcode == OPC_WRITE) forget(xfer);
        return;
      end
      if (xfer.use_sgl) begin
        sgl_bytes = 0;
        foreach (xfer.elems[i])
          if (xfer.elems[i].kind == SGL_DATA || xfer.opcode == OPC_READ)
            sgl_bytes += xfer.elems[i].length;
        if (sgl_bytes < xfer.blocks * host_block_bytes(xfer)) begin
          model.controller_error(cmd, SCT_GENERIC, SC_SGL_DATA_LEN);
          if (xfer.opcode == OPC_WRITE) forget(xfer);
          return;
        end
      end

      if (xfer.opcode == OPC_READ) predict_read(xfer, cmd, skip_first, skip_length);
      else predict_write(xfer, cmd, addrs, skip_first, skip_length);
    endfunction

    // A read fills the buffer in range order: data and inline PI, then separate metadata
    function void predict_read(unv_tb_xfer xfer, unv_tb_cmd cmd, ref int unsigned skip_first[$],
                               ref int unsigned skip_length[$]);
      int unsigned size;
      int unsigned position;
      bit [7:0] metadata[$];
      size = ns(xfer.nsid).block_bytes();
      position = 0;
      for (int unsigned block = 0; block < xfer.blocks; block++) begin
        bit [63:0] lba;
        bit [63:0] tuple;
        lba = xfer.slba + block;
        for (int unsigned offset = 0; offset < size; offset++) begin
          if (range_index(position, skip_first, skip_length) >= 0)
            cmd.data.push_back(model.expected_media.read8(xfer.nsid, lba, offset));
          position++;
        end
        tuple = media_tuple(model.expected_media, xfer.nsid, lba, size);
        if (has_pi(xfer.nsid)) begin
          bit [14:0] status;
          status = check_tuple(xfer, block, block_guard(model.expected_media, xfer.nsid, lba, size),
                               tuple);
          if (status != 0 && cmd.status == 0) cmd.status = status;
        end
        if (pi_on_link(xfer))
          for (int i = 0; i < PI_BYTES; i++)
            if (ns(xfer.nsid).ext) begin
              if (range_index(position, skip_first, skip_length) >= 0)
                cmd.data.push_back(tuple_host_byte(tuple, i));
              position++;
            end else metadata.push_back(tuple_host_byte(tuple, i));
      end
      foreach (metadata[i]) cmd.data.push_back(metadata[i]);
    endfunction

    // A write takes the host stream, checks or makes each tuple and predicts the media
    function void predict_write(unv_tb_xfer xfer, unv_tb_cmd cmd, ref bit [63:0] addrs[$],
                                ref int unsigned skip_first[$], ref int unsigned skip_length[$]);
      int unsigned size;
      size = ns(xfer.nsid).block_bytes();
      for (int unsigned block = 0; block < xfer.blocks; block++) begin
        byte_q_t data;
        bit [63:0] tuple;
        bit [14:0] status;
        source_block(xfer, block, addrs, skip_first, skip_length, data);
        tuple = '0;
        if (ns(xfer.nsid).ms8) begin
          if (!pi_on_link(xfer))
            tuple = make_tuple(crc16_t10dif(data), xfer.lbat, expected_ref(xfer, block));
          else
            for (int i = 0; i < PI_BYTES; i++)
              tuple[63-8*i-:8] = model.host.read8(
                  addrs[tuple_index(xfer, addrs.size(), block, i, skip_first, skip_length)]);
        end
        if (has_pi(xfer.nsid) && pi_on_link(xfer)) begin
          status = check_tuple(xfer, block, crc16_t10dif(data), tuple);
          if (status != 0 && cmd.status == 0) cmd.status = status;
        end
        foreach (data[offset])
          model.expected_media.write8(xfer.nsid, xfer.slba + block, offset, data[offset]);
        if (ns(xfer.nsid).ms8)
          put_media_tuple(model.expected_media, xfer.nsid, xfer.slba + block, size, tuple);
      end
      if (cmd.status != 0) forget(xfer);
      else model.media_writers.push_back(cmd);
    endfunction

    // A failed write leaves its blocks and tuples undefined
    function void forget(unv_tb_xfer xfer);
      int unsigned size;
      size = ns(xfer.nsid).block_bytes() + (ns(xfer.nsid).ms8 ? PI_BYTES : 0);
      for (int unsigned block = 0; block < xfer.blocks; block++)
        for (int unsigned offset = 0; offset < size; offset++)
          model.expected_media.bytes.delete(unv_tb_media::key(xfer.nsid, xfer.slba + block, offset));
    endfunction
  endclass

endpackage
