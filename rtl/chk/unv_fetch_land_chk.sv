// Tag, landing and SQE assembly checks of the fetch unit's delivery side.
module unv_fetch_land_chk #(
    parameter int unsigned NUM_TAGS  = 32,
    parameter int unsigned LAND_SQES = 128,
    parameter int unsigned TagW      = 5,
    parameter int unsigned LandW     = 7
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             commit,
    input logic [      6:0] commit_count,
    input logic             release_now,    // the head burst leaves the tag table
    input logic [      6:0] release_count,
    input logic [   TagW:0] tag_alloc,
    input logic [   TagW:0] tag_free,
    input logic             beat_valid,
    input logic [ TagW-1:0] beat_tag,
    input logic             land_we,
    input logic [  LandW:0] land_waddr,
    input logic [LandW-1:0] beat_land,      // landing slot of the beat's burst
    input logic [      6:0] beat_count,     // SQEs of the beat's burst
    input logic [  LandW:0] land_raddr,
    input logic [LandW-1:0] head_land,      // landing slot of the head burst
    input logic [      6:0] deliver_index,
    input logic             drop,
    input logic             deliver_step,
    input logic             deliver_half,
    input logic             half_valid,
    input logic             half_second,
    input logic [      1:0] sqe_building
);

  logic active;

  assign active = rst_n && !clear;

  // OCCUPANCY
  // Tags and landing space are counted from commit to release, apart from the arbiter's
  // count, which must keep both within the buffer.
  int unsigned land_held;

  always_ff @(posedge clk) begin
    if (!active) begin
      land_held <= 0;
    end else begin
      land_held <= land_held + (commit ? int'(commit_count) : 0)
          - (release_now ? int'(release_count) : 0);
    end
  end

  a_land_bound :
  assert property (@(posedge clk) disable iff (!active) land_held <= LAND_SQES)
  else $error("landing buffer overflow, %0d SQEs held", land_held);

  a_land_commit :
  assert property (@(posedge clk) disable iff (!active)
      commit |-> land_held + int'(commit_count) <= LAND_SQES)
  else $error("burst of %0d committed with %0d SQEs already held", commit_count, land_held);

  logic [TagW:0] tags_held;

  assign tags_held = tag_alloc - tag_free;

  a_tags_bound :
  assert property (@(posedge clk) disable iff (!active) int'(tags_held) <= NUM_TAGS)
  else $error("fetch tags over-allocated");

  // TAGS IN USE
  // A beat belongs to a tag that was allocated and not yet freed.
  logic [TagW-1:0] beat_age;

  assign beat_age = beat_tag - tag_free[TagW-1:0];

  a_beat_tag_live :
  assert property (@(posedge clk) disable iff (!active)
      beat_valid |-> (TagW + 1)'(beat_age) < (tag_alloc - tag_free))
  else $error("read data for fetch tag %0d, which is not in use", beat_tag);

  // LANDING WRITES
  // A beat stays inside the two beats an SQE of its burst was given.
  logic [LandW:0] beat_offset;

  assign beat_offset = land_waddr - {beat_land, 1'b0};

  a_land_in_burst :
  assert property (@(posedge clk) disable iff (!active)
      land_we |-> int'(beat_offset) < 2 * int'(beat_count))
  else $error("landing write at %0d outside its burst of %0d SQEs", land_waddr, beat_count);

  // HEAD OF THE TAG TABLE
  // The stepped read address stays on the head burst's beats.
  a_read_addr :
  assert property (@(posedge clk) disable iff (!active)
      deliver_step |-> land_raddr == {head_land + LandW'(deliver_index), deliver_half})
  else $error("landing read at %0d, the head burst's beat is elsewhere", land_raddr);

  a_drop_or_deliver :
  assert property (@(posedge clk) disable iff (!active) !(drop && deliver_step))
  else $error("burst dropped and delivered in one cycle");

  // SQE ASSEMBLY
  // An SQE is counted from its first landing read until its second half is pushed.
  a_building_count :
  assert property (@(posedge clk) disable iff (!active)
      sqe_building == 2'(deliver_half) + 2'(half_valid && half_second))
  else
    $error(
        "%0d SQEs counted in assembly, %0d seen",
        sqe_building,
        2'(deliver_half) + 2'(half_valid && half_second)
    );

endmodule
