module blw_map_swap_formal
  import blw_pkg::*;
#(
    parameter bit Alternate = 1'b1,
    parameter bit Banks = 1'b1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        compute_tick_i,
    input logic                        playout_tick_i,
    input logic                        commit_pass_i,
    input logic                        swap_allow_i,
    input logic                        cancel_i,
    input logic                        write_i,
    input logic         [MapAddrW-1:0] write_word_i,
    input logic         [        31:0] write_data_i,
    input map_derived_t                derived_i,
    input logic         [MapAddrW-1:0] word_i
);

  logic staging_bank;
  logic compute_bank;
  logic playout_bank;
  logic compute_valid;
  logic playout_valid;
  logic swap_pending;
  logic compute_switch;
  logic playout_switch;

  blw_map_swap u_swap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .compute_tick_i  (compute_tick_i),
      .playout_tick_i  (playout_tick_i),
      .commit_pass_i   (commit_pass_i),
      .swap_allow_i    (swap_allow_i),
      .cancel_i        (cancel_i),
      .staging_bank_o  (staging_bank),
      .compute_bank_o  (compute_bank),
      .playout_bank_o  (playout_bank),
      .compute_valid_o (compute_valid),
      .playout_valid_o (playout_valid),
      .swap_pending_o  (swap_pending),
      .compute_switch_o(compute_switch),
      .playout_switch_o(playout_switch)
  );

  // Start in reset
  logic started_q = 1'b0;
  logic live_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q    <= rst_ni;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // The compute tick is at ComputePhase and the playout tick at phase 0. Control writes
  // the staging bank and starts a check only while no swap is pending.
  logic [MapAddrW-1:0] word_q;
  logic                compute_seen_q;
  logic                playout_owed_q;

  always_ff @(posedge clk_i) begin
    word_q <= word_i;
    if (!rst_ni) begin
      compute_seen_q <= 1'b0;
      playout_owed_q <= 1'b0;
    end else if (compute_tick_i) begin
      compute_seen_q <= 1'b1;
      playout_owed_q <= 1'b1;
    end else if (playout_tick_i) begin
      playout_owed_q <= 1'b0;
    end
  end

  always_comb begin
    assume (!(compute_tick_i && playout_tick_i));
    if (started_q) begin
      assume (word_i == word_q);
    end
    if (rst_ni) begin
      assume (!(write_i && swap_pending));
      assume (!(commit_pass_i && swap_pending));
    end
    if (Alternate && rst_ni) begin
      assume (!(compute_tick_i && playout_owed_q));
      assume (!(playout_tick_i && !playout_owed_q));
    end
  end

  // Last cycle
  logic compute_tick_q;
  logic playout_tick_q;
  logic commit_q;
  logic allow_q;
  logic cancel_q;
  logic compute_bank_q;
  logic playout_bank_q;
  logic compute_valid_q;
  logic playout_valid_q;
  logic pending_q;

  always_ff @(posedge clk_i) begin
    compute_tick_q  <= compute_tick_i;
    playout_tick_q  <= playout_tick_i;
    commit_q        <= commit_pass_i;
    allow_q         <= swap_allow_i;
    cancel_q        <= cancel_i;
    compute_bank_q  <= compute_bank;
    playout_bank_q  <= playout_bank;
    compute_valid_q <= compute_valid;
    playout_valid_q <= playout_valid;
    pending_q       <= swap_pending;
  end

  logic compute_moved;
  logic playout_moved;

  assign compute_moved = compute_bank != compute_bank_q || compute_valid != compute_valid_q;
  assign playout_moved = playout_bank != playout_bank_q || playout_valid != playout_valid_q;

  // The compute side has taken the pending swap and the playout side has not
  logic compute_taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || playout_tick_i) begin
      compute_taken_q <= 1'b0;
    end else if (compute_tick_i && swap_pending && swap_allow_i && compute_valid) begin
      compute_taken_q <= 1'b1;
    end
  end

  // The timed commit cancels only a swap that is pending and that the compute side
  // has not taken, never in the cycle of a compute switch, and a commit cannot pass
  // while a swap is pending
  always_comb begin
    if (rst_ni) begin
      assume (!cancel_i || (swap_pending && !compute_taken_q && !(compute_tick_i && swap_allow_i)));
    end
  end

  // Invariants of the bank roles
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      roles_a :
      assert (u_swap.playout_wait_q ?
          (swap_pending && compute_valid && playout_valid && compute_bank != playout_bank) :
          (compute_bank == playout_bank && compute_valid == playout_valid));
      taken_a : assert (compute_taken_q == u_swap.playout_wait_q);
      staging_a : assert (staging_bank != compute_bank);
      owed_a : assert (!Alternate || !u_swap.playout_wait_q || playout_owed_q);
    end
  end

  // No write reaches a bank in use
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      write_compute_a :
      assert (!((write_i || commit_pass_i) && compute_valid && staging_bank == compute_bank));
      write_playout_a :
      assert (!((write_i || commit_pass_i) && playout_valid && staging_bank == playout_bank));
    end
  end

  // The words and derived values of a bank in use hold still
  if (Banks) begin : g_banks
    blw_map_if compute_map ();
    blw_map_if playout_map ();

    logic       [31:0] staging_rdata;
    logic       [31:0] compute_rdata;
    logic       [31:0] playout_rdata;
    map_image_t        staging_image;

    blw_map_banks u_banks (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .staging_bank_i (staging_bank),
        .compute_bank_i (compute_bank),
        .playout_bank_i (playout_bank),
        .compute_valid_i(compute_valid),
        .playout_valid_i(playout_valid),
        .write_i        (write_i),
        .write_word_i   (write_word_i),
        .write_data_i   (write_data_i),
        .derived_write_i(commit_pass_i),
        .derived_i      (derived_i),
        .elec_disable_i ('0),
        .read_word_i    (word_i),
        .staging_rdata_o(staging_rdata),
        .active_rdata_o (compute_rdata),
        .sweep_bank_i   (playout_bank),
        .sweep_word_i   (word_i),
        .sweep_rdata_o  (playout_rdata),
        .staging_image_o(staging_image),
        .compute_map    (compute_map),
        .playout_map    (playout_map)
    );

    logic         [31:0] compute_rdata_q;
    logic         [31:0] playout_rdata_q;
    map_derived_t        compute_derived_q;
    map_derived_t        playout_derived_q;

    always_ff @(posedge clk_i) begin
      compute_rdata_q   <= compute_rdata;
      playout_rdata_q   <= playout_rdata;
      compute_derived_q <= compute_map.derived;
      playout_derived_q <= playout_map.derived;
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && live_q) begin
        compute_word_a :
        assert (compute_moved || !compute_valid || compute_rdata == compute_rdata_q);
        playout_word_a :
        assert (playout_moved || !playout_valid || playout_rdata == playout_rdata_q);
        compute_derived_a :
        assert (compute_moved || !compute_valid || compute_map.derived == compute_derived_q);
        playout_derived_a :
        assert (playout_moved || !playout_valid || playout_map.derived == playout_derived_q);
      end
    end
  end

  // Switching order
  always_ff @(posedge clk_i) begin
    if (rst_ni && live_q) begin
      compute_at_tick_a : assert (!compute_moved || (compute_tick_q && pending_q && allow_q));
      playout_at_tick_a :
      assert (!playout_moved ||
          (playout_tick_q && compute_bank_q == playout_bank && compute_valid_q) ||
          (compute_tick_q && !compute_valid_q));
      playout_follows_a :
      assert (!playout_moved || (playout_bank == compute_bank && playout_valid == compute_valid));
      pending_set_a : assert (!commit_q || swap_pending);
      cancel_a : assert (!cancel_q || (!swap_pending && !compute_moved));
    end
  end

  // The compute side takes a pending swap on the next compute tick and the playout
  // side on the playout tick after it
  always_ff @(posedge clk_i) begin
    if (Alternate && rst_ni && live_q) begin
      compute_progress_a : assert (!(compute_tick_q && pending_q && allow_q) || compute_moved);
      playout_progress_a :
      assert (!(playout_tick_q && compute_taken_q) || (!swap_pending && playout_moved));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      second_swap_c : cover (playout_switch && compute_valid_q && !compute_switch);
      cancel_c : cover (cancel_q && compute_valid && !swap_pending);
      held_off_c : cover (compute_tick_q && pending_q && !allow_q && compute_valid);
    end
  end

endmodule
