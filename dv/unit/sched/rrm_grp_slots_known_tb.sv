// Four-state check that the group slots give known member words after reset.
`timescale 1ns / 1ps
`include "rrm_widths.vh"

module rrm_grp_slots_known_tb;

  localparam integer MEMBERS = `RRM_GRP_MEMBERS;
  localparam integer SLOTS = `RRM_GRP_SLOTS;

  reg                          clk;
  reg                          rst_n;
  reg  [       `RRM_GRP_W-1:0] load_slot;
  wire [              MEMBERS-1:0] load_seen;
  wire [              MEMBERS-1:0] load_joined;
  wire [              MEMBERS-1:0] load_live;
  wire [              MEMBERS-1:0] load_checked;
  wire [MEMBERS*`RRM_CTX_W-1:0] load_ctx;
  wire                         load_closed;
  wire                         look_member;
  wire                         look_held;
  wire                         grp_free_valid;
  wire                         unlink_want;
  integer                      slot;
  integer                      failures;

  // Every input but the clock, the reset and the slot read is held idle, so
  // every slot keeps its reset state and its word must be known.
  rrm_grp_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .result_valid    (1'b0),
      .result_die      ('0),
      .result_grp      (1'b0),
      .result_grp_slot ('0),
      .result_grp_place('0),
      .join_valid      (1'b0),
      .join_live       (1'b0),
      .join_slot       ('0),
      .join_place      ('0),
      .join_ctx        ('0),
      .link_group      (1'b0),
      .enq_valid       (1'b0),
      .grp_close_valid (1'b0),
      .grp_close_slot  ('0),
      .close_die       (),
      .arrive_valid    (1'b0),
      .arrive_ok       (1'b0),
      .arrive_slot     ('0),
      .arrive_place    ('0),
      .take_valid      (1'b0),
      .take_slot       ('0),
      .load_slot       (load_slot),
      .load_seen       (load_seen),
      .load_joined     (load_joined),
      .load_live       (load_live),
      .load_checked    (load_checked),
      .load_ctx        (load_ctx),
      .load_closed     (load_closed),
      .end_begin_valid ('0),
      .end_begin_slot  ('0),
      .end_done_valid  ('0),
      .end_done_slot   ('0),
      .slot_ended      (),
      .unlink_want     (unlink_want),
      .unlink_slot     (),
      .unlink_die      (),
      .unlink_accept   (1'b0),
      .unlink_done     (1'b0),
      .unlink_done_slot('0),
      .look_ctx        ('0),
      .look_member     (look_member),
      .look_held       (look_held),
      .remove_valid    (1'b0),
      .remove_ctx      ('0),
      .ev_clear_valid  (1'b0),
      .ev_clear_ctx    ('0),
      .grp_free_valid  (grp_free_valid),
      .grp_free_slot   ()
  );

  always #1 clk = !clk;

  initial begin
    clk       = 1'b0;
    rst_n     = 1'b0;
    load_slot = '0;
    failures  = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // SLOT WORDS
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      load_slot = slot[`RRM_GRP_W-1:0];
      #1;
      if ($isunknown({load_seen, load_joined, load_live, load_checked, load_closed})) begin
        $display("FAIL slot %0d reads unknown member bits after reset: seen %b joined %b live %b checked %b closed %b",
                 slot, load_seen, load_joined, load_live, load_checked, load_closed);
        failures = failures + 1;
      end
      @(posedge clk);
    end

    // CONTROL OUTPUTS
    if ($isunknown({look_member, look_held, grp_free_valid, unlink_want})) begin
      $display("FAIL control outputs unknown after reset");
      failures = failures + 1;
    end

    if (failures == 0) begin
      $display("PASS group slots known after reset, %0d slots read", SLOTS);
    end else begin
      $error("%0d slots read unknown", failures);
    end
    $finish;
  end

endmodule
