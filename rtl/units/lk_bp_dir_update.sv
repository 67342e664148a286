// New contents of the base entry and the four tagged entries of one retired block, computed in the
// write cycle of a direction update from the rows read in the cycle before. Providers are found
// again from those rows, each conditional slot steps its provider's counter and, when provider and
// alternate disagree, the provider's u. Then the lowest mispredicted slot allocates above its
// provider: into an entry that already holds the tag, else into the lowest free one, else every
// entry above ages.
module lk_bp_dir_update
  import lk_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_check,
    input  logic [      SLOTS-1:0]                      i_cond,
    input  logic [      SLOTS-1:0]                      i_taken,
    input  logic [      SLOTS-1:0]                      i_pred_taken,
    input  logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0]      i_lookup_tag,
    input  logic [      SLOTS-1:0][           1:0]      i_base,
    input  logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0]      i_tag,
    input  logic [TAGE_TABLES-1:0][     SLOTS-1:0]      i_slot_valid,
    input  logic [TAGE_TABLES-1:0][     SLOTS-1:0][2:0] i_ctr,
    input  logic [TAGE_TABLES-1:0][           1:0]      i_u,
    output logic [      SLOTS-1:0][           1:0]      o_base,
    output logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0]      o_tag,
    output logic [TAGE_TABLES-1:0][     SLOTS-1:0]      o_slot_valid,
    output logic [TAGE_TABLES-1:0][     SLOTS-1:0][2:0] o_ctr,
    output logic [TAGE_TABLES-1:0][           1:0]      o_u
);

  localparam logic [2:0] ALLOC_TAKEN = 3'd4;
  localparam logic [2:0] ALLOC_NOT_TAKEN = 3'd3;

  // A u step as a map from old to new value, so the slot-ordered chain of steps on one entry
  // folds as a tree of map compositions instead of sixteen saturating steps in series
  typedef logic [3:0][1:0] u_map_t;

  localparam u_map_t U_KEEP = {2'd3, 2'd2, 2'd1, 2'd0};
  localparam u_map_t U_UP = {2'd3, 2'd3, 2'd2, 2'd1};
  localparam u_map_t U_DOWN = {2'd2, 2'd1, 2'd0, 2'd0};

  function automatic u_map_t u_then(u_map_t first, u_map_t second);
    u_map_t result;
    for (int x = 0; x < 4; x++) result[x] = second[first[x]];
    return result;
  endfunction

  // Providers found again from the rows read
  dir_pred_t                              found;
  logic      [SLOTS-1:0][TAGE_TABLES-1:0] provider_hot;
  logic      [SLOTS-1:0]                  provider_taken;

  lk_bp_dir_resolve u_resolve (
      .i_clk           (i_clk),
      .i_check         (i_check),
      .i_base          (i_base),
      .i_lookup_tag    (i_lookup_tag),
      .i_tag           (i_tag),
      .i_slot_valid    (i_slot_valid),
      .i_ctr           (i_ctr),
      .i_u             (i_u),
      .i_link          ('0),
      .o_dir           (found),
      .o_provider_hot  (provider_hot),
      .o_provider_taken(provider_taken)
  );

  // Provider counter steps
  logic [TAGE_TABLES-1:0][SLOTS-1:0][2:0] stepped_ctr;

  always_comb begin
    o_base = i_base;
    stepped_ctr = i_ctr;
    for (int i = 0; i < SLOTS; i++) begin
      if (i_cond[i] && (provider_hot[i] == '0)) begin
        if (i_taken[i] && (i_base[i] != 2'd3)) o_base[i] = i_base[i] + 2'd1;
        if (!i_taken[i] && (i_base[i] != 2'd0)) o_base[i] = i_base[i] - 2'd1;
      end
      for (int t = 0; t < TAGE_TABLES; t++) begin
        if (i_cond[i] && provider_hot[i][t]) begin
          if (i_taken[i] && (i_ctr[t][i] != 3'd7)) stepped_ctr[t][i] = i_ctr[t][i] + 3'd1;
          if (!i_taken[i] && (i_ctr[t][i] != 3'd0)) stepped_ctr[t][i] = i_ctr[t][i] - 3'd1;
        end
      end
    end
  end

  // Usefulness steps, in slot order
  logic [TAGE_TABLES-1:0][1:0] stepped_u;

  always_comb begin
    u_map_t maps[SLOTS];
    for (int t = 0; t < TAGE_TABLES; t++) begin
      for (int i = 0; i < SLOTS; i++) begin
        maps[i] = U_KEEP;
        if (i_cond[i] && provider_hot[i][t] && (provider_taken[i] != found.alt_taken[i])) begin
          maps[i] = (provider_taken[i] == i_taken[i]) ? U_UP : U_DOWN;
        end
      end
      for (int width = SLOTS >> 1; width >= 1; width = width >> 1) begin
        for (int j = 0; j < width; j++) maps[j] = u_then(maps[2*j], maps[2*j+1]);
      end
      stepped_u[t] = maps[0][i_u[t]];
    end
  end

  // Allocation for the lowest mispredicted slot
  logic [      SLOTS-1:0] mispredict;
  logic [      SLOTS-1:0] alloc_slot;
  logic                   alloc;
  logic                   alloc_taken;
  logic [TAGE_TABLES-1:0] alloc_provider;
  logic [TAGE_TABLES-1:0] above;
  logic [TAGE_TABLES-1:0] holds_tag;
  logic [TAGE_TABLES-1:0] free;
  logic [TAGE_TABLES-1:0] set_hot;
  logic [TAGE_TABLES-1:0] fresh_hot;
  logic [TAGE_TABLES-1:0] age;

  assign mispredict  = i_cond & (i_pred_taken ^ i_taken);
  assign alloc_slot  = mispredict & ~(mispredict - SLOTS'(1));
  assign alloc       = mispredict != '0;
  assign alloc_taken = |(alloc_slot & i_taken);

  always_comb begin
    alloc_provider = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (alloc_slot[i]) alloc_provider = alloc_provider | provider_hot[i];
    end
    for (int t = 0; t < TAGE_TABLES; t++) begin
      above[t] = alloc && ((alloc_provider >> t) == '0);
    end
  end

  assign holds_tag = above & found.tag_hit;

  always_comb begin
    for (int t = 0; t < TAGE_TABLES; t++) free[t] = above[t] && (i_u[t] == 2'd0);
  end

  assign set_hot   = holds_tag & ~(holds_tag - TAGE_TABLES'(1));
  assign fresh_hot = (holds_tag == '0) ? (free & ~(free - TAGE_TABLES'(1))) : '0;
  assign age       = ((holds_tag == '0) && (free == '0)) ? above : '0;

  // New tagged entries
  always_comb begin
    for (int t = 0; t < TAGE_TABLES; t++) begin
      o_tag[t]        = i_tag[t];
      o_slot_valid[t] = i_slot_valid[t];
      o_ctr[t]        = stepped_ctr[t];
      o_u[t]          = stepped_u[t];
      for (int i = 0; i < SLOTS; i++) begin
        if (set_hot[t] && alloc_slot[i]) begin
          o_slot_valid[t][i] = 1'b1;
          o_ctr[t][i] = alloc_taken ? ALLOC_TAKEN : ALLOC_NOT_TAKEN;
        end
      end
      if (fresh_hot[t]) begin
        o_tag[t] = i_lookup_tag[t];
        o_slot_valid[t] = alloc_slot;
        o_u[t] = 2'd0;
        for (int i = 0; i < SLOTS; i++) begin
          o_ctr[t][i] = alloc_slot[i] ? (alloc_taken ? ALLOC_TAKEN : ALLOC_NOT_TAKEN) : 3'd0;
        end
      end
      if (age[t] && (i_u[t] != 2'd0)) o_u[t] = i_u[t] - 2'd1;
    end
  end

  logic unused_found;
  assign unused_found = ^{found.taken, found.provider, found.prov_ctr, found.u, found.link};

`ifndef SYNTHESIS
  a_one_allocation :
  assert property (@(posedge i_clk) i_check |-> $onehot0(set_hot | fresh_hot))
  else $error("lk_bp_dir_update: more than one table allocated");

  a_alloc_above_provider :
  assert property (@(posedge i_clk) i_check |-> ((set_hot | fresh_hot | age) & alloc_provider) == '0)
  else $error("lk_bp_dir_update: allocation at or below the provider");

  a_fresh_has_no_tag :
  assert property (@(posedge i_clk) i_check |-> (fresh_hot & found.tag_hit) == '0)
  else $error("lk_bp_dir_update: fresh entry in a table that holds the tag");

  a_aged_untouched :
  assert property (@(posedge i_clk) i_check |-> (age & found.tag_hit) == '0)
  else $error("lk_bp_dir_update: aged entry holds the tag");
`endif

endmodule
