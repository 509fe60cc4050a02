// Read pause and resume messages to the FTL, by the read units of each tag that wait for their host writes.
module unv_cmd_pause
  import unv_pkg::*;
#(
    parameter int unsigned ENTRIES   = 16,
    parameter int unsigned CAP_SHIFT = 1,   // the cap is the read quota over 2**CAP_SHIFT
    parameter int unsigned CAP_MAX   = 3    // 0 builds no pauses
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic ftl_discard,
    input logic [CHUNK_W:0] rd_quota,

    // Read packets opened, their host writes issued, and chunks freed
    input logic                   open_valid,
    input logic     [  CTX_W-1:0] open_ctx,
    input logic     [CHUNK_W-1:0] open_chunk,
    input logic                   issued_valid,
    input logic     [CHUNK_W-1:0] issued_chunk,
    input logic                   free_valid,
    input unv_dir_e               free_dir,
    input logic     [CHUNK_W-1:0] free_chunk,

    // Messages to the FTL
    output logic             ftl_rd_pause_valid,
    input  logic             ftl_rd_pause_ready,
    output logic [CTX_W-1:0] ftl_rd_pause_tag,
    output logic             ftl_rd_pause_on
);

  localparam int unsigned NumChunks = 1 << CHUNK_W;
  localparam int unsigned CountW = CHUNK_W + 1;
  localparam int unsigned EntryW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned Checks = 3;  // an open, an issue and a free in one cycle

  // CAP
  // Half of the read quota by default. A quarter held the extended-LBA SGL reads below their
  // rate, since they issue their host writes in pieces and keep more units waiting.
  logic [CountW-1:0] cap;
  logic [CountW-1:0] quota_part;

  assign quota_part = CountW'(rd_quota >> CAP_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap <= CountW'(1);
    end else if (quota_part == '0) begin
      cap <= CountW'(1);
    end else if (quota_part > CountW'(CAP_MAX)) begin
      cap <= CountW'(CAP_MAX);
    end else begin
      cap <= quota_part;
    end
  end

  // READ CHUNK OWNERS
  // A chunk waits from its packet's open until its unit's host writes are issued, or until
  // it is freed without them (a failed unit)
  logic [NumChunks-1:0] owner_held;
  logic [    CTX_W-1:0] owner_ctx  [NumChunks];
  logic                 read_free;
  logic                 issue_ends;
  logic                 free_ends;

  assign read_free  = free_valid && (free_dir == DIR_C2H);
  assign issue_ends = issued_valid && owner_held[issued_chunk];
  assign free_ends  = read_free && owner_held[free_chunk];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      owner_held <= '0;
    end else begin
      for (int c = 0; c < NumChunks; c++) begin
        if (issued_valid && issued_chunk == CHUNK_W'(c)) owner_held[c] <= 1'b0;
        if (read_free && free_chunk == CHUNK_W'(c)) owner_held[c] <= 1'b0;
        if (open_valid && open_chunk == CHUNK_W'(c)) owner_held[c] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChunks; c++) begin
      if (open_valid && open_chunk == CHUNK_W'(c)) owner_ctx[c] <= open_ctx;
    end
  end

  // STAGE 1: TAGS TO CHECK
  // Check 0 is the tag of an opened packet, checks 1 and 2 the owner of a chunk that stops
  // waiting by its issue or its free. Each is
  // counted against the table after its own change, so the last check of a tag always sees
  // its latest count.
  logic [Checks-1:0] s1_valid;
  logic [ CTX_W-1:0] s1_ctx   [Checks];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= '0;
    end else begin
      s1_valid <= {free_ends, issue_ends, open_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid) s1_ctx[0] <= open_ctx;
    if (issue_ends) s1_ctx[1] <= owner_ctx[issued_chunk];
    if (free_ends) s1_ctx[2] <= owner_ctx[free_chunk];
  end

  // STAGE 2: CHUNKS OF EACH TAG
  logic [   Checks-1:0] s2_valid;
  logic [    CTX_W-1:0] s2_ctx   [Checks];
  logic [NumChunks-1:0] s2_match [Checks];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= '0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Checks; k++) begin
      s2_ctx[k] <= s1_ctx[k];
      for (int c = 0; c < NumChunks; c++) begin
        s2_match[k][c] <= owner_held[c] && (owner_ctx[c] == s1_ctx[k]);
      end
    end
  end

  // STAGE 3: COUNTS
  // Bytes are counted first, so the sum is a short tree
  function automatic logic [CountW-1:0] ones(input logic [NumChunks-1:0] bits);
    logic [3:0] part;
    ones = '0;
    for (int group = 0; group < NumChunks / 8; group++) begin
      part = '0;
      for (int index = 0; index < 8; index++) begin
        part = part + 4'(bits[group*8+index]);
      end
      ones = ones + CountW'(part);
    end
  endfunction

  logic [Checks-1:0] s3_valid;
  logic [ CTX_W-1:0] s3_ctx   [Checks];
  logic [CountW-1:0] s3_count [Checks];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid <= '0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Checks; k++) begin
      s3_ctx[k]   <= s2_ctx[k];
      s3_count[k] <= ones(s2_match[k]);
    end
  end

  // STAGE 4: PAUSE LIST
  // An entry holds a tag that should be paused (want) or that the FTL has taken a pause for
  // (told). Only an opened packet makes an entry. When the list is full the tag is not
  // paused, and its next packet checks it again.
  logic [ENTRIES-1:0] entry_busy;
  logic [ENTRIES-1:0] entry_want;
  logic [ENTRIES-1:0] entry_told;
  logic [ENTRIES-1:0] entry_sending;  // its message waits at the port
  logic [  CTX_W-1:0] entry_tag                                       [ENTRIES];
  logic [ Checks-1:0] over;
  logic [ENTRIES-1:0] hit                                             [ Checks];
  logic               open_hit;
  logic               any_idle;
  logic [ EntryW-1:0] idle_index;
  logic               make;
  logic [ENTRIES-1:0] retire;

  always_comb begin
    for (int k = 0; k < Checks; k++) begin
      over[k] = s3_count[k] >= cap;
      for (int e = 0; e < ENTRIES; e++) begin
        hit[k][e] = entry_busy[e] && (entry_tag[e] == s3_ctx[k]);
      end
    end
  end

  assign open_hit = |hit[0];

  always_comb begin
    any_idle   = 1'b0;
    idle_index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_busy[e]) begin
        any_idle   = 1'b1;
        idle_index = EntryW'(e);
      end
    end
  end

  assign make   = (CAP_MAX != 0) && s3_valid[0] && over[0] && !open_hit && any_idle;
  assign retire = entry_busy & ~entry_want & ~entry_told & ~entry_sending;

  // MESSAGE OUT
  // Resumes go ahead of pauses. A message's on bit is the entry's want when it is loaded,
  // and a want that changes while the message waits is sent again after it.
  // A new message loads only with the port empty or its message taken, so the pick sees the
  // waiting entry as told already. Its resume then goes ahead of pauses queued behind it.
  // Only the entry of the waiting message can be sending.
  logic [ENTRIES-1:0] told_after;
  logic [ENTRIES-1:0] ready_to_send;
  logic [ENTRIES-1:0] resume_to_send;
  logic               any_send;
  logic               any_resume;
  logic [ EntryW-1:0] send_index;
  logic [ EntryW-1:0] resume_index;
  logic [ EntryW-1:0] pick;
  logic               out_valid;
  logic [ EntryW-1:0] out_entry;
  logic               taken;
  logic               load;

  always_comb begin
    told_after = entry_told;
    if (out_valid) told_after[out_entry] = ftl_rd_pause_on;
  end

  assign ready_to_send  = entry_busy & (entry_want ^ told_after);
  assign resume_to_send = ready_to_send & told_after;

  always_comb begin
    any_send     = 1'b0;
    any_resume   = 1'b0;
    send_index   = '0;
    resume_index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (ready_to_send[e]) begin
        any_send   = 1'b1;
        send_index = EntryW'(e);
      end
      if (resume_to_send[e]) begin
        any_resume   = 1'b1;
        resume_index = EntryW'(e);
      end
    end
  end

  // The discard ends a cycle before the clear starts, so its copy keeps the port quiet in
  // that cycle and the clear then holds it from its first one
  logic discard_q;

  always_ff @(posedge clk) begin
    if (!rst_n) discard_q <= 1'b0;
    else discard_q <= ftl_discard;
  end

  assign pick  = any_resume ? resume_index : send_index;
  assign taken = out_valid && ftl_rd_pause_ready;
  assign load  = any_send && (!out_valid || taken) && !ftl_discard && !discard_q && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_busy    <= '0;
      entry_want    <= '0;
      entry_told    <= '0;
      entry_sending <= '0;
      out_valid     <= 1'b0;
    end else begin
      entry_busy <= entry_busy & ~retire;
      for (int k = 0; k < Checks; k++) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (s3_valid[k] && hit[k][e]) begin
            entry_want[e] <= over[k];
            if (over[k]) entry_busy[e] <= 1'b1;
          end
        end
      end
      if (make) begin
        entry_busy[idle_index] <= 1'b1;
        entry_want[idle_index] <= 1'b1;
        entry_told[idle_index] <= 1'b0;
      end

      if (taken) begin
        entry_told[out_entry]    <= ftl_rd_pause_on;
        entry_sending[out_entry] <= 1'b0;
      end
      if (load) begin
        entry_sending[pick] <= 1'b1;
      end
      if (ftl_discard) begin
        out_valid <= 1'b0;
        entry_sending <= '0;
      end else if (load) begin
        out_valid <= 1'b1;
      end else if (taken) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (make) entry_tag[idle_index] <= s3_ctx[0];
    if (load) begin
      out_entry        <= pick;
      ftl_rd_pause_tag <= entry_tag[pick];
      ftl_rd_pause_on  <= entry_want[pick];
    end
  end

  assign ftl_rd_pause_valid = out_valid;

endmodule
