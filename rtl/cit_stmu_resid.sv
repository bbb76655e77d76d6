// KV tile residency of windowed jobs: lookup, next-use replacement and slot release.
module cit_stmu_resid
  import cit_pkg::*;
  import cit_stmu_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  resid_job_t                    job,
    // Visits from the windowed traversal
    input  logic                          in_valid,
    output logic                          in_ready,
    input  visit_t                        in_visit,
    // Fetches to the address pipeline
    output logic                          out_valid,
    input  logic                          out_ready,
    output fetch_t                        out_fetch,
    output agen_in_t                      out_operands,
    // Releases of evicted and retired slots
    output logic                          op_valid,
    output slot_op_t                      op,
    output logic                          op_evict,
    input  logic                          op_ready,
    // Grants of fetched tiles, from the issue stage
    input  logic                          grant_write,
    input  logic       [     ENTRY_W-1:0] grant_entry,
    input  slot_ref_t                     grant_slot,
    input  logic       [     ENTRY_W-1:0] lookup_entry,
    output slot_ref_t                     lookup_slot,
    // Posted counts, from the post stage
    input  logic                          add_valid,
    input  logic       [     ENTRY_W-1:0] add_entry,
    // Slot counts at zero
    input  logic       [NUM_KV_SLOTS-1:0] gbuf_stmu_kv_idle,
    // Abort drain
    input  logic       [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    input  logic       [NUM_JOB_TAGS-1:0] clear,
    output logic       [NUM_JOB_TAGS-1:0] holds,
    output logic       [NUM_JOB_TAGS-1:0] entry_holds,
    // A visit is in hand
    output logic                          busy,
    // Nothing of the job is held
    output logic                          idle
);

  localparam int unsigned ENTRIES = RESID_ENTRIES;
  localparam int unsigned LEAVES = 32;
  localparam int unsigned KEY_W = 1 + 2 * $bits(coord_t);
  localparam int unsigned TREE_STAGES = 4;
  localparam int unsigned KV_INDEX_W = $clog2(NUM_KV_SLOTS);
  localparam int unsigned COUNT_MAX = (1 << REF_W) - 1;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_RESIDENT,
    ENTRY_RETIRING
  } entry_state_e;

  typedef struct packed {
    logic               eligible;
    logic [KEY_W-1:0]   key;
    logic [ENTRY_W-1:0] entry;
  } candidate_t;

  // Queries whose window holds KV tile index of one dimension, as group indices
  function automatic logic [2*COORD_W-1:0] group_range(
      logic [COORD_W-1:0] index, logic [COORD_W-1:0] last, logic [COORD_W-1:0] window,
      logic [1:0] log2);
    logic [COORD_W-1:0] half_window;
    logic [COORD_W-1:0] low;
    logic [COORD_W-1:0] high;
    logic [  COORD_W:0] reach;
    half_window = window >> 1;
    reach = {1'b0, index} + {1'b0, half_window};
    if (last < window) begin
      low  = '0;
      high = last;
    end else begin
      low  = (index <= window) ? '0 : index - window + half_window;
      high = ((index >= last - window) || (reach > {1'b0, last})) ? last : reach[COORD_W-1:0];
    end
    return {low >> log2, high >> log2};
  endfunction

  function automatic logic [COORD_W-1:0] at_least(logic [COORD_W-1:0] value,
                                                  logic [COORD_W-1:0] floor);
    return (value < floor) ? floor : value;
  endfunction

  function automatic candidate_t later_of(candidate_t left, candidate_t right);
    if (left.eligible && (!right.eligible || (left.key > right.key))) begin
      return left;
    end
    return right;
  endfunction

  // ENTRY STATE
  entry_state_e [ENTRIES-1:0] state_q;
  coord_t [ENTRIES-1:0] tile_q;
  coord_t [ENTRIES-1:0] group_low_q;
  coord_t [ENTRIES-1:0] group_high_q;
  logic [ENTRIES-1:0][PENDING_W-1:0] pending_q;
  logic [ENTRIES-1:0][REF_W-1:0] posted_q;
  slot_ref_t [ENTRIES-1:0] slot_q;
  job_tag_t [ENTRIES-1:0] entry_tag_q;

  logic [ENTRIES-1:0] granted_q;  // slot_q holds the slot of the current tile

  assign lookup_slot = slot_q[lookup_entry];

  always_ff @(posedge clk) begin
    if (grant_write) begin
      slot_q[grant_entry] <= grant_slot;
    end
  end

  // CURRENT VISIT
  logic item_valid_q;
  visit_t item_q;
  logic item_done;
  logic settle_done;
  logic [$clog2(TREE_STAGES+1)-1:0] settle_q;

  assign in_ready = !item_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
      settle_q <= '0;
    end else begin
      if (in_valid && in_ready) begin
        item_valid_q <= 1'b1;
        settle_q <= ($bits(settle_q))'(TREE_STAGES);
      end else begin
        if (item_done) begin
          item_valid_q <= 1'b0;
        end
        if (!settle_done) begin
          settle_q <= settle_q - 1'b1;
        end
      end
    end
  end

  assign settle_done = settle_q == '0;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      item_q <= in_visit;
    end
  end

  // LOOKUP
  logic [ENTRIES-1:0] hit_vector;
  logic [ENTRIES-1:0] room_vector;
  logic [ENTRIES-1:0] free_vector;
  logic [ENTRIES-1:0] free_pick;
  logic [ENTRY_W-1:0] hit_entry;
  logic [ENTRY_W-1:0] free_entry;
  logic hit;
  logic hit_room;
  logic free_any;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      hit_vector[entry] = (state_q[entry] == ENTRY_RESIDENT) && (tile_q[entry] == item_q.tile) &&
          (entry_tag_q[entry] == item_q.fetch.tag);
      room_vector[entry] = ({1'b0, posted_q[entry]} + (REF_W + 1)'(item_q.fetch.cores)) <=
          (REF_W + 1)'(COUNT_MAX);
      free_vector[entry] = state_q[entry] == ENTRY_FREE;
    end
    free_pick  = free_vector & ~(free_vector - 1'b1);
    hit_entry  = '0;
    free_entry = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      hit_entry  = hit_entry | (ENTRY_W'(entry) & {ENTRY_W{hit_vector[entry]}});
      free_entry = free_entry | (ENTRY_W'(entry) & {ENTRY_W{free_pick[entry]}});
    end
    hit = hit_vector != '0;
    hit_room = (hit_vector & room_vector) != '0;
    free_any = free_vector != '0;
  end

  // NEXT-USE KEYS
  // The key orders resident tiles by their next visit: the current group
  // when the tile is still ahead in it, else the first later group of the
  // box of groups that use it, and never after the last of them.
  candidate_t [LEAVES-1:0] leaf;
  candidate_t [LEAVES-1:0] leaf_q;

  always_comb begin
    leaf = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      coord_t low;
      coord_t high;
      coord_t group;
      coord_t next;
      logic   in_t;
      logic   in_h;
      logic   in_w;
      logic   ahead;
      logic   never;
      low   = group_low_q[entry];
      high  = group_high_q[entry];
      group = item_q.group;
      in_t  = (group.t >= low.t) && (group.t <= high.t);
      in_h  = (group.h >= low.h) && (group.h <= high.h);
      in_w  = (group.w >= low.w) && (group.w <= high.w);
      ahead = in_t && in_h && in_w && (tile_q[entry] > item_q.tile);
      never = 1'b0;
      next  = group;
      if (ahead) begin
        next = group;
      end else if (in_t && in_h && (group.w < high.w)) begin
        next.w = at_least(group.w + 1'b1, low.w);
      end else if (in_t && (group.h < high.h)) begin
        next.h = at_least(group.h + 1'b1, low.h);
        next.w = low.w;
      end else if (group.t < high.t) begin
        next.t = at_least(group.t + 1'b1, low.t);
        next.h = low.h;
        next.w = low.w;
      end else begin
        never = 1'b1;
        next  = '0;
      end
      leaf[entry].eligible = state_q[entry] == ENTRY_RESIDENT;
      leaf[entry].key = {never, next, tile_q[entry]};
      leaf[entry].entry = ENTRY_W'(entry);
    end
  end

  // COMPARATOR TREE
  // Two levels per stage; the visit waits for the tree to settle.
  candidate_t [15:0] level1;
  candidate_t [7:0] level2_q;
  candidate_t [3:0] level3;
  candidate_t [1:0] level4_q;
  logic victim_eligible_q;
  logic [ENTRY_W-1:0] victim_entry_q;
  // Only the choice leaves the tree.
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t victim;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int node = 0; node < 16; node++) begin
      level1[node] = later_of(leaf_q[2*node], leaf_q[2*node+1]);
    end
    for (int node = 0; node < 4; node++) begin
      level3[node] = later_of(level2_q[2*node], level2_q[2*node+1]);
    end
    victim = later_of(level4_q[0], level4_q[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_q <= '0;
      level2_q <= '0;
      level4_q <= '0;
      victim_eligible_q <= 1'b0;
      victim_entry_q <= '0;
    end else begin
      leaf_q <= leaf;
      for (int node = 0; node < 8; node++) begin
        level2_q[node] <= later_of(level1[2*node], level1[2*node+1]);
      end
      for (int node = 0; node < 2; node++) begin
        level4_q[node] <= later_of(level3[2*node], level3[2*node+1]);
      end
      victim_eligible_q <= victim.eligible;
      victim_entry_q <= victim.entry;
    end
  end

  // RETIREMENT
  // A retiring slot is released once every post of it has been counted.
  logic [ENTRIES-1:0] retire_vector;
  logic [ENTRIES-1:0] retire_pick;
  logic [ENTRY_W-1:0] retire_entry;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      retire_vector[entry] = (state_q[entry] == ENTRY_RETIRING) && (pending_q[entry] == '0);
    end
    retire_pick  = retire_vector & ~(retire_vector - 1'b1);
    retire_entry = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      retire_entry = retire_entry | (ENTRY_W'(entry) & {ENTRY_W{retire_pick[entry]}});
    end
  end

  // COUNTED POSTS
  // A counted post is taken off one cycle after its add, so the zero test never sees the add's
  // slot idle from before the add, even with a register on the idle flag.
  logic add_valid_q;
  logic [ENTRY_W-1:0] add_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      add_entry_q <= '0;
    end else begin
      add_valid_q <= add_valid;
      add_entry_q <= add_entry;
    end
  end

  // RELEASE RECORDS
  // The records must fit in the reserve. While a miss waits for its slot, the other entries and
  // the records then hold at most NUM_KV_SLOTS - 1 slots, so one slot frees without waiting for
  // a later fetch.
  if ((RELEASE_RECORDS == 0) || (RELEASE_RECORDS > KV_RESERVE)) begin : g_records_fit
    $error("release records must be between 1 and the KV reserve");
  end

  // An evicted slot waits here until the posts of its tile have been counted. Those posts were
  // emitted before the tile that now holds the entry, so they are the first adds that name
  // the entry, and each add goes to the open record of its entry before the entry itself.
  typedef struct packed {
    logic               valid;
    job_tag_t           tag;
    logic [ENTRY_W-1:0] entry;
    slot_ref_t          slot;
    logic [PENDING_W-1:0] count;
  } release_record_t;

  release_record_t [RELEASE_RECORDS-1:0] record_q;
  logic [RELEASE_RECORDS-1:0] record_free;
  logic [RELEASE_RECORDS-1:0] record_free_pick;
  logic [RELEASE_RECORDS-1:0] record_done;
  logic [RELEASE_RECORDS-1:0] record_done_pick;
  logic [RELEASE_RECORDS-1:0] record_add;
  logic [ENTRIES-1:0] record_open;
  logic record_free_any;
  logic record_release;
  slot_ref_t record_release_slot;

  always_comb begin
    record_open = '0;
    record_release_slot = '0;
    for (int record = 0; record < RELEASE_RECORDS; record++) begin
      record_free[record] = !record_q[record].valid;
      record_done[record] = record_q[record].valid && (record_q[record].count == '0);
      record_add[record] = add_valid_q && record_q[record].valid &&
          (record_q[record].entry == add_entry_q) && (record_q[record].count != '0);
      if (record_q[record].valid && (record_q[record].count != '0)) begin
        record_open[record_q[record].entry] = 1'b1;
      end
    end
    record_free_pick = record_free & ~(record_free - 1'b1);
    record_done_pick = record_done & ~(record_done - 1'b1);
    for (int record = 0; record < RELEASE_RECORDS; record++) begin
      if (record_done_pick[record]) begin
        record_release_slot = record_q[record].slot;
      end
    end
    record_free_any = record_free != '0;
  end

  // DECISION
  logic op_load_ready;
  logic out_load_ready;
  logic is_kv;
  logic place;  // a KV tile takes an entry
  logic evict;
  logic retire;
  logic [ENTRY_W-1:0] place_entry;
  logic [ENTRY_W-1:0] visit_entry;
  logic emit;

  assign op_load_ready = !op_valid || op_ready;

  // The victim is chosen among all resident tiles. It needs a free release record, its own
  // slot granted, and no older record still open on its entry.
  logic victim_ready;

  assign victim_ready = (state_q[victim_entry_q] == ENTRY_RESIDENT) &&
      granted_q[victim_entry_q] && !record_open[victim_entry_q] && record_free_any &&
      (entry_tag_q[victim_entry_q] == item_q.fetch.tag);
  assign out_load_ready = !out_valid || out_ready;
  assign is_kv = item_q.kind == VISIT_KV;

  logic item_draining;

  assign item_draining = cmd_unit_drain[item_q.fetch.tag];

  always_comb begin
    place = 1'b0;
    evict = 1'b0;
    emit = 1'b0;
    item_done = 1'b0;
    place_entry = free_entry;
    visit_entry = hit_entry;
    if (item_valid_q && item_draining) begin
      item_done = 1'b1;
    end else if (item_valid_q && out_load_ready) begin
      case (item_q.kind)
        VISIT_Q: begin
          emit = 1'b1;
          item_done = 1'b1;
        end
        VISIT_KV: begin
          if (hit) begin
            emit = hit_room;
            item_done = hit_room;
          end else if (free_any) begin
            place = 1'b1;
            emit = 1'b1;
            item_done = 1'b1;
            visit_entry = free_entry;
          end else if (settle_done && victim_eligible_q && victim_ready) begin
            place = 1'b1;
            evict = 1'b1;
            emit = 1'b1;
            item_done = 1'b1;
            place_entry = victim_entry_q;
            visit_entry = victim_entry_q;
          end
        end
        default: begin
          item_done = 1'b1;
        end
      endcase
    end
    record_release = op_load_ready && (record_done != '0);
    retire = !record_release && op_load_ready && (retire_vector != '0);
  end

  // ENTRY UPDATE
  coord_t place_low;
  coord_t place_high;

  always_comb begin
    logic [2:0][2*COORD_W-1:0] range;
    range[2] = group_range(item_q.tile.t, job.last_tile.t, job.window.t, job.group_log2[2]);
    range[1] = group_range(item_q.tile.h, job.last_tile.h, job.window.h, job.group_log2[1]);
    range[0] = group_range(item_q.tile.w, job.last_tile.w, job.window.w, job.group_log2[0]);
    place_low = {
      range[2][2*COORD_W-1:COORD_W], range[1][2*COORD_W-1:COORD_W], range[0][2*COORD_W-1:COORD_W]
    };
    place_high = {range[2][COORD_W-1:0], range[1][COORD_W-1:0], range[0][COORD_W-1:0]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= '0;
      pending_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic up;
        logic down;
        up   = emit && is_kv && (visit_entry == ENTRY_W'(entry));
        down = add_valid_q && (add_entry_q == ENTRY_W'(entry));
        pending_q[entry] <= pending_q[entry] + PENDING_W'(up) - PENDING_W'(down);
        if (item_valid_q && (item_q.kind == VISIT_UNIT_END) &&
            (state_q[entry] == ENTRY_RESIDENT)) begin
          state_q[entry] <= ENTRY_RETIRING;
        end
        // A drained job's tiles are never hit again. Once every unit has drained the tag, its
        // entries are emptied and the tile manager releases their slots itself.
        if ((state_q[entry] == ENTRY_RESIDENT) && cmd_unit_drain[entry_tag_q[entry]]) begin
          state_q[entry] <= ENTRY_RETIRING;
        end
        if ((state_q[entry] != ENTRY_FREE) && clear[entry_tag_q[entry]]) begin
          state_q[entry]   <= ENTRY_FREE;
          pending_q[entry] <= '0;
        end
        if (retire && retire_pick[entry]) begin
          state_q[entry] <= ENTRY_FREE;
        end
        if (place && (place_entry == ENTRY_W'(entry))) begin
          state_q[entry] <= ENTRY_RESIDENT;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else begin
      for (int record = 0; record < RELEASE_RECORDS; record++) begin
        if (record_add[record]) begin
          record_q[record].count <= record_q[record].count - 1'b1;
        end
        if (record_release && record_done_pick[record]) begin
          record_q[record].valid <= 1'b0;
        end
        if (record_q[record].valid && clear[record_q[record].tag]) begin
          record_q[record].valid <= 1'b0;
        end
        if (evict && record_free_pick[record]) begin
          record_q[record].valid <= 1'b1;
          record_q[record].tag <= entry_tag_q[victim_entry_q];
          record_q[record].entry <= victim_entry_q;
          record_q[record].slot <= slot_q[victim_entry_q];
          record_q[record].count <= pending_q[victim_entry_q] -
              PENDING_W'(add_valid_q && (add_entry_q == victim_entry_q));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (place && (place_entry == ENTRY_W'(entry))) begin
          granted_q[entry] <= 1'b0;
        end else if (grant_write && (grant_entry == ENTRY_W'(entry))) begin
          granted_q[entry] <= 1'b1;
        end
      end
    end
  end

  // POSTED COUNT
  // Counts added to the entry's slot since it was last seen with no reader and nothing
  // uncounted. It bounds the slot count from above, so a hit that fits under it cannot
  // overflow the count.
  logic [ENTRIES-1:0] entry_idle;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_idle[entry] = (pending_q[entry] == '0) &&
          gbuf_stmu_kv_idle[KV_INDEX_W'(slot_q[entry].slot - slot_id_t'(FIRST_KV_SLOT))];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic [REF_W-1:0] base;
        base = (entry_idle[entry] || (place && (place_entry == ENTRY_W'(entry)))) ? '0 :
            posted_q[entry];
        if (emit && is_kv && (visit_entry == ENTRY_W'(entry))) begin
          posted_q[entry] <= base + REF_W'(item_q.fetch.cores);
        end else if (entry_idle[entry]) begin
          posted_q[entry] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_tag_q <= '0;
    end else if (place) begin
      entry_tag_q[place_entry] <= item_q.fetch.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (place) begin
      tile_q[place_entry] <= item_q.tile;
      group_low_q[place_entry] <= place_low;
      group_high_q[place_entry] <= place_high;
    end
  end

  // RELEASES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op_evict <= 1'b0;
      op <= '0;
    end else if (op_load_ready) begin
      op_valid <= record_release || retire;
      op_evict <= record_release;
      op.op <= SLOT_OP_RELEASE;
      op.count <= '0;
      op.slot <= record_release ? record_release_slot.slot : slot_q[retire_entry].slot;
      op.gen <= record_release ? record_release_slot.gen : slot_q[retire_entry].gen;
    end
  end

  // FETCHES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_load_ready) begin
      out_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_fetch <= item_q.fetch;
      out_fetch.hit <= is_kv && hit;
      out_fetch.entry <= visit_entry;
      out_operands <= item_q.operands;
    end
  end

  assign busy = item_valid_q || out_valid;

  always_comb begin
    holds = '0;
    entry_holds = '0;
    if (item_valid_q) begin
      holds[item_q.fetch.tag] = 1'b1;
    end
    if (out_valid) begin
      holds[out_fetch.tag] = 1'b1;
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (state_q[entry] != ENTRY_FREE) begin
        entry_holds[entry_tag_q[entry]] = 1'b1;
      end
    end
    for (int record = 0; record < RELEASE_RECORDS; record++) begin
      if (record_q[record].valid) begin
        entry_holds[record_q[record].tag] = 1'b1;
      end
    end
  end

  always_comb begin
    idle = !item_valid_q && !out_valid && !op_valid && (record_free == '1);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      idle = idle && (state_q[entry] == ENTRY_FREE);
    end
  end

endmodule
