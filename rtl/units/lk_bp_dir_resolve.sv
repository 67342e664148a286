// Direction of every slot of one block from its base entry and the four tagged entries.
// Per slot the provider is the highest table whose entry holds the lookup's tag with the
// slot's valid bit set, and the alternate is the next one below it, the base table when none.
// A weak provider counter (3 or 4) in an entry whose u is 0 hands the direction to the alternate.
module lk_bp_dir_resolve
  import lk_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_check,
    input  logic      [      SLOTS-1:0][            1:0]      i_base,
    input  logic      [TAGE_TABLES-1:0][ TAGE_TAG_W-1:0]      i_lookup_tag,
    input  logic      [TAGE_TABLES-1:0][ TAGE_TAG_W-1:0]      i_tag,
    input  logic      [TAGE_TABLES-1:0][      SLOTS-1:0]      i_slot_valid,
    input  logic      [TAGE_TABLES-1:0][      SLOTS-1:0][2:0] i_ctr,
    input  logic      [TAGE_TABLES-1:0][            1:0]      i_u,
    input  dir_link_t                                         i_link,
    output dir_pred_t                                         o_dir,
    output logic      [      SLOTS-1:0][TAGE_TABLES-1:0]      o_provider_hot,
    output logic      [      SLOTS-1:0]                       o_provider_taken
);

  localparam int PROVIDER_W = 3;

  logic [TAGE_TABLES-1:0]                  tag_hit;
  logic [      SLOTS-1:0][TAGE_TABLES-1:0] match;
  logic [      SLOTS-1:0][TAGE_TABLES-1:0] alternate_hot;

  assign o_dir.link = i_link;

  // Tag compare
  for (genvar t = 0; t < TAGE_TABLES; t++) begin : g_tag
    assign tag_hit[t] = i_tag[t] == i_lookup_tag[t];
    assign o_dir.tag_hit[t] = tag_hit[t];
    assign o_dir.u[t] = tag_hit[t] ? i_u[t] : 2'd0;
  end

  // Provider and alternate per slot
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [PROVIDER_W-1:0] provider;
      logic [           2:0] provider_ctr;
      logic [           1:0] provider_u;
      logic                  alternate_taken;
      logic                  use_alternate;
      int                    above;

      for (int t = 0; t < TAGE_TABLES; t++) match[i][t] = tag_hit[t] && i_slot_valid[t][i];

      // A table provides when nothing above it matches, and is the alternate when exactly one
      // table above it matches
      for (int t = 0; t < TAGE_TABLES; t++) begin
        above = 0;
        for (int h = t + 1; h < TAGE_TABLES; h++) above += int'(match[i][h]);
        o_provider_hot[i][t] = match[i][t] && (above == 0);
        alternate_hot[i][t]  = match[i][t] && (above == 1);
      end

      provider = '0;
      provider_ctr = {1'b0, i_base[i]};
      provider_u = '0;
      alternate_taken = i_base[i][1];
      for (int t = 0; t < TAGE_TABLES; t++) begin
        if (o_provider_hot[i][t]) begin
          provider     = PROVIDER_W'(t + 1);
          provider_ctr = i_ctr[t][i];
          provider_u   = i_u[t];
        end
        if (alternate_hot[i][t]) alternate_taken = i_ctr[t][i][2];
      end

      o_provider_taken[i] = (provider != '0) ? provider_ctr[2] : i_base[i][1];
      use_alternate = (provider != '0) && (provider_ctr inside {3'd3, 3'd4}) && (provider_u == '0);

      o_dir.taken[i] = use_alternate ? alternate_taken : o_provider_taken[i];
      o_dir.alt_taken[i] = alternate_taken;
      o_dir.provider[i] = provider;
      o_dir.prov_ctr[i] = provider_ctr;
    end
  end

`ifndef SYNTHESIS
  for (genvar i = 0; i < SLOTS; i++) begin : g_check
    a_provider_onehot :
    assert property (@(posedge i_clk) i_check |-> $onehot0(o_provider_hot[i]))
    else $error("lk_bp_dir_resolve: slot %0d has two providers", i);

    a_alternate_below_provider :
    assert property (@(posedge i_clk) i_check && (alternate_hot[i] != '0) |->
        (o_provider_hot[i] > alternate_hot[i]))
    else $error("lk_bp_dir_resolve: slot %0d alternate not below its provider", i);

    a_provider_counter :
    assert property (@(posedge i_clk) i_check && (o_dir.provider[i] == '0) |->
        !o_dir.prov_ctr[i][2])
    else $error("lk_bp_dir_resolve: slot %0d base counter wider than two bits", i);
  end
`endif

endmodule
