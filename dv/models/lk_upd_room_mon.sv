// Judges every table update start and every wait against the room rule of the write buffers
module lk_upd_room_mon
  import lk_pkg::*;
#(
    parameter int PRINT_MAX = 5
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input p0_lookup_t          i_p0,
    input walk_t               i_walk,
    input retire_block_t [1:0] i_retire,
    input logic                i_retire_ready,
    input dir_update_t         i_dir_upd,
    input btb_update_t         i_btb_upd,
    input ind_update_t         i_ind_upd,
    input logic                i_dir_room,
    input logic                i_btb_room,
    input logic                i_ind_room
);

  // Tables in the order of the room inputs
  localparam int TABLES = 3;
  localparam int DIR = 0;
  localparam int BTB = 1;
  localparam int IND = 2;
  localparam string TABLE_NAMES[TABLES] = '{"direction", "target-array", "indirect"};

  // Two-row buffers: the indirect table and the target-array ways
  localparam int IND_BUFFER = 0;
  localparam int WAY_BUFFER = 1;
  localparam int BUFFERS = WAY_BUFFER + BTB_WAYS;

  typedef logic [$bits(pc_t)+$bits(hist_snap_t)-1:0] dir_key_t;
  typedef logic [$bits(pc_t)+IPATH_W-1:0] ind_key_t;

  // Rows that surely wait in a two-row buffer. The row changed by an update started two cycles
  // ago is held in this cycle whatever the drain does, and the one started a cycle ago is the
  // write-back the rule adds. Two different rows fill the buffer. We count no row that an
  // update leaves unchanged. A four-row direction buffer is never judged, because one that
  // drains a row in every cycle holds at most one, and it takes three to fill it.
  typedef struct packed {
    logic                 valid;
    logic [BTB_SET_W-1:0] row;
  } row_t;

  row_t                      held_row     [  BUFFERS];
  row_t                      back_row     [  BUFFERS];

  // Table contents, for the way and the change of each write
  lk_pred_model::pred_tables tables;

  // Handover into the update queue: last cycle for each key
  longint                    handed_dir   [dir_key_t];
  longint                    handed_ind   [ind_key_t];
  longint                    handed_start [     pc_t];
  longint                    handed_after [     pc_t];
  pc_t                       prev_start;
  bit                        prev_valid;

  // Cycles since the last start of each table, by what the rule allowed
  longint                    last_start   [   TABLES];
  longint                    open_cycles  [   TABLES] [$];
  longint                    room_cycles  [   TABLES] [$];
  longint                    full_cycles  [   TABLES] [$];
  longint                    read_cycles  [   TABLES] [$];

  longint                    cycle;
  bit                        walked;

  // Counts
  int unsigned               taken_right  [   TABLES];
  int unsigned               refused_room [   TABLES];
  int unsigned               refused_full [   TABLES];
  int unsigned               refused_read [   TABLES];
  int unsigned               owner_unknown[   TABLES];
  int unsigned               refused_right[   TABLES];
  int unsigned               errors;

  initial begin
    tables = new();
    cycle  = 0;
    errors = 0;
    walked = 1'b0;
    for (int t = 0; t < TABLES; t++) begin
      taken_right[t]   = 0;
      refused_room[t]  = 0;
      refused_full[t]  = 0;
      refused_read[t]  = 0;
      owner_unknown[t] = 0;
      refused_right[t] = 0;
    end
    clear();
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= PRINT_MAX) $error("[upd_room] cycle %0d: %s", cycle, text);
  endfunction

  function automatic void clear();
    for (int b = 0; b < BUFFERS; b++) begin
      held_row[b] = '0;
      back_row[b] = '0;
    end
    handed_dir.delete();
    handed_ind.delete();
    handed_start.delete();
    handed_after.delete();
    prev_valid = 1'b0;
    for (int t = 0; t < TABLES; t++) begin
      last_start[t] = cycle;
      open_cycles[t].delete();
      room_cycles[t].delete();
      full_cycles[t].delete();
      read_cycles[t].delete();
    end
  endfunction

  function automatic int table_of(int b);
    return (b == IND_BUFFER) ? IND : BTB;
  endfunction

  // The stored fields of a target-array entry, without the model's own flags
  function automatic lk_pred_model::btb_entry_t stored(lk_pred_model::btb_entry_t entry);
    entry.long_known   = 1'b0;
    entry.second_known = 1'b0;
    return entry;
  endfunction

  // Way an update writes, found as the model does, or -1 for a dropped second-target write
  function automatic int target_way(btb_update_t upd);
    logic [BTB_SET_W-1:0] set;
    logic [BTB_TAG_W-1:0] tag;
    set = lk_pred_model::btb_set(upd.start);
    tag = lk_pred_model::btb_tag(upd.start);
    if (upd.hit && tables.btb[set][upd.way].valid && tables.btb[set][upd.way].tag == tag)
      return int'(upd.way);
    for (int w = 0; w < BTB_WAYS; w++) begin
      if (tables.btb[set][w].valid && tables.btb[set][w].tag == tag) return w;
    end
    if (upd.second_valid && upd.known == '0 && !upd.long_valid) return -1;
    for (int w = 0; w < BTB_WAYS; w++) begin
      if (!tables.btb[set][w].valid) return w;
    end
    return int'(tables.alloc_count);
  endfunction

  // Apply the target-array and indirect writes started now and note the rows they change
  function automatic void apply_writes(bit btb_start, bit ind_start);
    logic [lk_pred_model::IND_PATH_W-1:0] path;
    logic [IND_SET_W-1:0] ind_set;
    lk_pred_model::ind_entry_t old_ways[IND_WAYS];
    logic [BTB_SET_W-1:0] btb_set;
    lk_pred_model::btb_entry_t old_entry;
    int way;

    if (ind_start) begin
      path = lk_pred_model::ind_path(i_ind_upd.ipath, i_ind_upd.link);
      ind_set = lk_pred_model::ind_set(i_ind_upd.start, path);
      old_ways = tables.ind[ind_set];
      tables.apply_ind(i_ind_upd);
      back_row[IND_BUFFER] = '{valid: tables.ind[ind_set] != old_ways, row: BTB_SET_W'(ind_set)};
    end

    if (btb_start) begin
      way = target_way(i_btb_upd);
      btb_set = lk_pred_model::btb_set(i_btb_upd.start);
      if (way >= 0) old_entry = tables.btb[btb_set][way];
      tables.apply_btb(i_btb_upd);
      if (way >= 0)
        back_row[WAY_BUFFER+way] = '{
            valid: stored(tables.btb[btb_set][way]) != stored(old_entry),
            row: btb_set
        };
    end
  endfunction

  // Latest handover that can have brought the write an update carries, or -1
  function automatic longint owner_cycle(int t);
    dir_key_t dir_key;
    ind_key_t ind_key;
    longint   owner;
    owner = -1;
    case (t)
      DIR: begin
        dir_key = {i_dir_upd.start, i_dir_upd.snap};
        if (handed_dir.exists(dir_key)) owner = handed_dir[dir_key];
      end
      IND: begin
        ind_key = {i_ind_upd.start, i_ind_upd.ipath};
        if (handed_ind.exists(ind_key)) owner = handed_ind[ind_key];
      end
      default: begin
        // A second-block target write of A comes in with the block after A
        if (handed_start.exists(i_btb_upd.start)) owner = handed_start[i_btb_upd.start];
        if (i_btb_upd.second_valid && handed_after.exists(
                i_btb_upd.start
            ) && handed_after[i_btb_upd.start] > owner)
          owner = handed_after[i_btb_upd.start];
      end
    endcase
    return owner;
  endfunction

  // The write an update carries was the oldest of its table in every cycle after both its
  // handover and the table's previous start
  function automatic void judge_wait(int t, pc_t start);
    longint owner;
    longint since;
    owner = owner_cycle(t);
    if (owner < 0) begin
      owner_unknown[t]++;
    end else begin
      since = (owner > last_start[t]) ? owner : last_start[t];
      for (int i = 0; i < open_cycles[t].size(); i++) begin
        if (open_cycles[t][i] > since)
          fail($sformatf(
               "%s write of block %h waited in cycle %0d with room and no lookup in the way",
               TABLE_NAMES[t],
               start,
               open_cycles[t][i]
               ));
      end
      for (int i = 0; i < room_cycles[t].size(); i++)
      if (room_cycles[t][i] > since) refused_room[t]++;
      for (int i = 0; i < full_cycles[t].size(); i++)
      if (full_cycles[t][i] > since) refused_full[t]++;
      for (int i = 0; i < read_cycles[t].size(); i++)
      if (read_cycles[t][i] > since) refused_read[t]++;
    end
    last_start[t] = cycle;
    open_cycles[t].delete();
    room_cycles[t].delete();
    full_cycles[t].delete();
    read_cycles[t].delete();
  endfunction

  function automatic void step();
    bit  second_read;
    bit  restart_pair;
    bit  start        [TABLES];
    bit  room         [TABLES];
    bit  full         [TABLES];
    pc_t start_pc     [TABLES];

    second_read = i_p0.valid && i_p0.blk_valid[1];
    restart_pair = i_p0.valid && !i_p0.pred_valid;
    start = '{i_dir_upd.valid === 1'b1, i_btb_upd.valid === 1'b1, i_ind_upd.valid === 1'b1};
    room = '{i_dir_room === 1'b1, i_btb_room === 1'b1, i_ind_room === 1'b1};
    start_pc = '{i_dir_upd.start, i_btb_upd.start, i_ind_upd.start};

    // Buffers that surely hold their depth with the write-back
    full = '{1'b0, 1'b0, 1'b0};
    for (int b = 0; b < BUFFERS; b++) begin
      if (held_row[b].valid && back_row[b].valid && held_row[b].row != back_row[b].row)
        full[table_of(b)] = 1'b1;
    end
    for (int t = 0; t < TABLES; t++) begin
      if (full[t] && room[t])
        fail($sformatf("%s room is high with a buffer at its depth", TABLE_NAMES[t]));
      else if (full[t]) refused_right[t]++;
    end

    // Starts and waits of the update queue
    for (int t = 0; t < TABLES; t++) begin
      if (start[t]) begin
        if (!room[t]) fail($sformatf("%s update started without room", TABLE_NAMES[t]));
        if (full[t])
          fail($sformatf("%s update started with a buffer at its depth", TABLE_NAMES[t]));
        if (second_read)
          fail($sformatf("%s update started beside a second-block lookup", TABLE_NAMES[t]));
        if (restart_pair)
          fail($sformatf("%s update started as a restart pair entered P0", TABLE_NAMES[t]));
        if (room[t] && !full[t] && !second_read && !restart_pair) taken_right[t]++;
        judge_wait(t, start_pc[t]);
      end else if (!room[t]) begin
        room_cycles[t].push_back(cycle);
        if (full[t]) full_cycles[t].push_back(cycle);
      end else if (second_read || restart_pair) begin
        read_cycles[t].push_back(cycle);
      end else begin
        open_cycles[t].push_back(cycle);
      end
    end

    // Handover after the starts, because a write handed over now waits from the next cycle
    for (int k = 0; k < 2; k++) begin
      if (i_retire_ready && i_retire[k].valid) begin
        handed_dir[{i_retire[k].start, i_retire[k].snap}] = cycle;
        handed_ind[{i_retire[k].start, i_retire[k].snap.ipath}] = cycle;
        handed_start[i_retire[k].start] = cycle;
        if (i_retire[k].nslots != '0) begin
          if (prev_valid) handed_after[prev_start] = cycle;
          prev_start = i_retire[k].start;
          prev_valid = 1'b1;
        end
      end
    end

    // Write-backs move into the buffers
    for (int b = 0; b < BUFFERS; b++) begin
      held_row[b] = back_row[b];
      back_row[b] = '0;
    end
    apply_writes(start[BTB], start[IND]);
  endfunction

  // Nothing is judged in reset or in the walk, and the tables start from the walk's values
  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      tables.reset();
      walked = 1'b0;
      clear();
    end else if (i_walk.valid === 1'b1) begin
      walked = 1'b1;
      clear();
    end else if (walked) begin
      step();
    end
    cycle++;
  end

  function automatic void report(output int unsigned taken, output int unsigned refused,
                                 output int unsigned failed);
    taken   = 0;
    refused = 0;
    for (int t = 0; t < TABLES; t++) begin
      $display(
          "[upd_room] %s: %0d updates taken by right, %0d cycles refused by right with a buffer surely full; %0d waits refused by the unit (%0d with a buffer surely full), %0d waits behind a second-block lookup or restart pair, %0d starts with no owner found",
          TABLE_NAMES[t], taken_right[t], refused_right[t], refused_room[t], refused_full[t],
          refused_read[t], owner_unknown[t]);
      taken += taken_right[t];
      refused += refused_right[t];
    end
    failed = errors;
    if (errors > 0) $error("[upd_room] %0d breaks of the room rule", errors);
  endfunction

endmodule
