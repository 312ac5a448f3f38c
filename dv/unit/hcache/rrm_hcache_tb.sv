// Test wrapper of the history cache that adds a parity-injection backdoor.
module rrm_hcache_tb #(
    parameter integer CACHE_SETS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire        lookup_valid,
    input wire [ 8:0] lookup_ctx,
    input wire [ 3:0] lookup_gen,
    input wire [ 6:0] lookup_die,
    input wire [13:0] lookup_block,
    input wire [ 1:0] lookup_zone,
    input wire [ 1:0] lookup_pt,
    input wire        lookup_host,
    input wire [ 3:0] lookup_cwmask,
    input wire        lookup_nbr_valid,
    input wire [ 1:0] lookup_nbr_zone,
    input wire [ 3:0] lookup_weight,
    input wire [ 3:0] lookup_min_conf,
    input wire        lookup_extrap,
    input wire        lookup_bank,
    input wire [ 8:0] lookup_temp_delta,
    input wire        lookup_grp,
    input wire [ 6:0] lookup_grp_slot,
    input wire [ 1:0] lookup_grp_place,

    input wire        tbl_wr_valid,
    input wire        tbl_wr_bank,
    input wire [15:0] tbl_wr_addr,
    input wire [31:0] tbl_wr_data,

    output wire         result_valid,
    output wire [  8:0] result_ctx,
    output wire [  3:0] result_gen,
    output wire [  6:0] result_die,
    output wire         result_host,
    output wire [  1:0] result_pt,
    output wire [  3:0] result_cwmask,
    output wire         result_hit,
    output wire [119:0] result_offsets,
    output wire [104:0] result_temp,
    output wire [  3:0] result_conf,
    output wire [  7:0] result_blkgen,
    output wire         result_grp,
    output wire [  6:0] result_grp_slot,
    output wire [  1:0] result_grp_place,

    output wire         first_valid,
    output wire [  8:0] first_ctx,
    output wire [104:0] first_offsets,

    input  wire         upd_valid,
    output wire         upd_ready,
    input  wire [  6:0] upd_die,
    input  wire [ 13:0] upd_block,
    input  wire [  1:0] upd_zone,
    input  wire [  1:0] upd_pt,
    input  wire [ 14:0] upd_levels,
    input  wire [119:0] upd_offsets,
    input  wire [  7:0] upd_blkgen,

    input  wire        s_erase_valid,
    output wire        s_erase_ready,
    input  wire [23:0] s_erase_data,

    output wire        cache_ready,
    output wire        cnt_hit,
    output wire        cnt_miss,
    output wire        cnt_member_hit,
    output wire        cnt_member_miss,
    output wire        cnt_pred_clamp,
    output wire        cnt_parity,
    output wire        cnt_update_drop,
    output wire        lookup_parity_valid,
    output wire [22:0] lookup_parity_key,
    output wire [ 8:0] lookup_parity_ctx,
    output wire        nbr_parity_valid,
    output wire [22:0] nbr_parity_key,
    output wire [ 8:0] nbr_parity_ctx,
    output wire        update_parity_valid,
    output wire [22:0] update_parity_key
);

  rrm_hcache #(
      .CACHE_SETS(CACHE_SETS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lookup_valid       (lookup_valid),
      .lookup_ctx         (lookup_ctx),
      .lookup_gen         (lookup_gen),
      .lookup_die         (lookup_die),
      .lookup_block       (lookup_block),
      .lookup_zone        (lookup_zone),
      .lookup_pt          (lookup_pt),
      .lookup_host        (lookup_host),
      .lookup_cwmask      (lookup_cwmask),
      .lookup_nbr_valid   (lookup_nbr_valid),
      .lookup_nbr_zone    (lookup_nbr_zone),
      .lookup_weight      (lookup_weight),
      .lookup_min_conf    (lookup_min_conf),
      .lookup_extrap      (lookup_extrap),
      .lookup_bank        (lookup_bank),
      .lookup_temp_delta  (lookup_temp_delta),
      .lookup_grp         (lookup_grp),
      .lookup_grp_slot    (lookup_grp_slot),
      .lookup_grp_place   (lookup_grp_place),
      .tbl_wr_valid       (tbl_wr_valid),
      .tbl_wr_bank        (tbl_wr_bank),
      .tbl_wr_addr        (tbl_wr_addr),
      .tbl_wr_data        (tbl_wr_data),
      .result_valid       (result_valid),
      .result_ctx         (result_ctx),
      .result_gen         (result_gen),
      .result_die         (result_die),
      .result_host        (result_host),
      .result_pt          (result_pt),
      .result_cwmask      (result_cwmask),
      .result_hit         (result_hit),
      .result_offsets     (result_offsets),
      .result_temp        (result_temp),
      .result_conf        (result_conf),
      .result_blkgen      (result_blkgen),
      .result_grp         (result_grp),
      .result_grp_slot    (result_grp_slot),
      .result_grp_place   (result_grp_place),
      .first_valid        (first_valid),
      .first_ctx          (first_ctx),
      .first_offsets      (first_offsets),
      .upd_valid          (upd_valid),
      .upd_ready          (upd_ready),
      .upd_die            (upd_die),
      .upd_block          (upd_block),
      .upd_zone           (upd_zone),
      .upd_pt             (upd_pt),
      .upd_levels         (upd_levels),
      .upd_offsets        (upd_offsets),
      .upd_blkgen         (upd_blkgen),
      .s_erase_valid      (s_erase_valid),
      .s_erase_ready      (s_erase_ready),
      .s_erase_data       (s_erase_data),
      .cache_ready        (cache_ready),
      .cnt_hit            (cnt_hit),
      .cnt_miss           (cnt_miss),
      .cnt_member_hit     (cnt_member_hit),
      .cnt_member_miss    (cnt_member_miss),
      .cnt_pred_clamp     (cnt_pred_clamp),
      .cnt_parity         (cnt_parity),
      .cnt_update_drop    (cnt_update_drop),
      .lookup_parity_valid(lookup_parity_valid),
      .lookup_parity_key  (lookup_parity_key),
      .lookup_parity_ctx  (lookup_parity_ctx),
      .nbr_parity_valid   (nbr_parity_valid),
      .nbr_parity_key     (nbr_parity_key),
      .nbr_parity_ctx     (nbr_parity_ctx),
      .update_parity_valid(update_parity_valid),
      .update_parity_key  (update_parity_key)
  );

  // BACKDOOR
  // Array 0 is tag copy A, 1 tag copy B, 2 data copy A and 3 data copy B
  // (bank given by way). Copy A keeps even and odd sets in halves of their
  // own, so its row is the set index without bit 0.
  export "DPI-C" task hcache_flip;

  task automatic hcache_flip(input int array_id, input int way, input int address,
                             input int bit_index);
    int half;
    int row;
    half = (array_id == 0 || array_id == 2) ? (address & 1) : 0;
    row  = (array_id == 0 || array_id == 2) ? (address >> 1) : address;
    if (array_id >= 2 && (way < 0 || way > 7)) array_id = -1;
    case (array_id * 16 + ((array_id >= 2) ? way : 0) * 2 + half)
      0: u_dut.u_tag_a_even.u_flops.backdoor_flip(row, bit_index);
      1: u_dut.u_tag_a_odd.u_flops.backdoor_flip(row, bit_index);
      16: u_dut.u_tag_b.u_flops.backdoor_flip(row, bit_index);
      32: u_dut.g_bank[0].u_data_a_even.u_flops.backdoor_flip(row, bit_index);
      33: u_dut.g_bank[0].u_data_a_odd.u_flops.backdoor_flip(row, bit_index);
      34: u_dut.g_bank[1].u_data_a_even.u_flops.backdoor_flip(row, bit_index);
      35: u_dut.g_bank[1].u_data_a_odd.u_flops.backdoor_flip(row, bit_index);
      36: u_dut.g_bank[2].u_data_a_even.u_flops.backdoor_flip(row, bit_index);
      37: u_dut.g_bank[2].u_data_a_odd.u_flops.backdoor_flip(row, bit_index);
      38: u_dut.g_bank[3].u_data_a_even.u_flops.backdoor_flip(row, bit_index);
      39: u_dut.g_bank[3].u_data_a_odd.u_flops.backdoor_flip(row, bit_index);
      40: u_dut.g_bank[4].u_data_a_even.u_flops.backdoor_flip(row, bit_index);
      41: u_dut.g_bank[4].u_data_a_odd.u_flops.backdoor_flip(row, bit_index);
      42: u_dut.g_bank[5].u_data_a_even.u_flops.backdoor_flip(row, bit_index);
      43: u_dut.g_bank[5].u_data_a_odd.u_flops.backdoor_flip(row, bit_index);
      44: u_dut.g_bank[6].u_data_a_even.u_flops.backdoor_flip(row, bit_index);
      45: u_dut.g_bank[6].u_data_a_odd.u_flops.backdoor_flip(row, bit_index);
      46: u_dut.g_bank[7].u_data_a_even.u_flops.backdoor_flip(row, bit_index);
      47: u_dut.g_bank[7].u_data_a_odd.u_flops.backdoor_flip(row, bit_index);
      48: u_dut.g_bank[0].u_data_b.u_flops.backdoor_flip(row, bit_index);
      50: u_dut.g_bank[1].u_data_b.u_flops.backdoor_flip(row, bit_index);
      52: u_dut.g_bank[2].u_data_b.u_flops.backdoor_flip(row, bit_index);
      54: u_dut.g_bank[3].u_data_b.u_flops.backdoor_flip(row, bit_index);
      56: u_dut.g_bank[4].u_data_b.u_flops.backdoor_flip(row, bit_index);
      58: u_dut.g_bank[5].u_data_b.u_flops.backdoor_flip(row, bit_index);
      60: u_dut.g_bank[6].u_data_b.u_flops.backdoor_flip(row, bit_index);
      62: u_dut.g_bank[7].u_data_b.u_flops.backdoor_flip(row, bit_index);
      default: $error("hcache_flip: no array %0d way %0d", array_id, way);
    endcase
  endtask

endmodule
