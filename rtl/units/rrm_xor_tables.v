// Stripe tables of both banks: die groups, member dies and per-group summaries, shared by the XOR engines.
`include "rrm_widths.vh"

module rrm_xor_tables #(
    parameter integer DIE_COUNT = 128,
    parameter integer PORTS = 2
) (
    input wire clk,
    input wire rst_n,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // DIE GROUP LOOKUP
    input  wire                  group_rd_en,
    input  wire                  group_rd_bank,
    input  wire [`RRM_DIE_W-1:0] group_rd_die,
    output wire                  group_valid,
    output wire [           3:0] group_index,

    // GROUP SUMMARY
    input  wire [   PORTS-1:0] summary_bank,
    input  wire [ 4*PORTS-1:0] summary_group,
    output wire [16*PORTS-1:0] summary_members,
    output wire [   PORTS-1:0] summary_bad,

    // MEMBER LOOKUP
    input  wire                  member_rd_en,
    input  wire                  member_rd_bank,
    input  wire [           3:0] member_rd_group,
    input  wire [           3:0] member_rd_index,
    output wire                  member_valid,
    output wire [`RRM_DIE_W-1:0] member_die
);

  `include "rrm_defs.vh"

  localparam integer DIE_AW = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1;
  localparam integer GROUP_ENTRY_W = RRM_GROUP_W + 1;
  localparam integer MEMBER_ENTRY_W = RRM_DIE_W + 1;
  localparam integer ROWS = 2 * RRM_GROUP_MEMBERS;
  localparam [RRM_DIE_W:0] DIE_LIMIT = DIE_COUNT[RRM_DIE_W:0];
  localparam [RRM_APB_ADDR_W-1:0] GROUP_END = RRM_TBL_DIE_GROUP + 16'h0200;
  localparam [RRM_APB_ADDR_W-1:0] MEMBER_END = RRM_TBL_GROUP_MEMBER + 16'h0400;

  // WRITE DECODE
  wire                 group_write;
  wire                 member_write;
  wire [RRM_DIE_W-1:0] write_die;
  wire [          3:0] write_group;
  wire [          3:0] write_member;
  wire                 write_valid_bit;
  wire [RRM_DIE_W-1:0] write_member_die;
  wire                 write_member_bad;

  assign write_die = tbl_wr_addr[2+:RRM_DIE_W];
  assign group_write = tbl_wr_valid && (tbl_wr_addr >= RRM_TBL_DIE_GROUP) &&
      (tbl_wr_addr < GROUP_END) && ({1'b0, write_die} < DIE_LIMIT);
  assign member_write = tbl_wr_valid && (tbl_wr_addr >= RRM_TBL_GROUP_MEMBER) &&
      (tbl_wr_addr < MEMBER_END);
  assign write_group = tbl_wr_addr[6+:4];
  assign write_member = tbl_wr_addr[2+:4];
  assign write_valid_bit = tbl_wr_data[RRM_GROUP_VALID_BIT];
  assign write_member_die = tbl_wr_data[0+:RRM_DIE_W];

  // A valid member on a die the build does not have could never complete, so it marks its group bad.
  assign write_member_bad = write_valid_bit && ({1'b0, write_member_die} >= DIE_LIMIT);

  // DIE GROUPS
  wire [GROUP_ENTRY_W-1:0] group_entry;

  rrm_ram_1r1w #(
      .WIDTH(GROUP_ENTRY_W),
      .DEPTH(2 << DIE_AW)
  ) u_groups (
      .clk    (clk),
      .rd_en  (group_rd_en),
      .rd_addr({group_rd_bank, group_rd_die[DIE_AW-1:0]}),
      .rd_data(group_entry),
      .wr_en  (group_write),
      .wr_addr({tbl_wr_bank, write_die[DIE_AW-1:0]}),
      .wr_data({write_valid_bit, tbl_wr_data[0+:RRM_GROUP_W]})
  );

  assign group_valid = group_entry[RRM_GROUP_W];
  assign group_index = group_entry[0+:RRM_GROUP_W];

  // MEMBER DIES
  wire [MEMBER_ENTRY_W-1:0] member_entry;

  rrm_ram_1r1w #(
      .WIDTH(MEMBER_ENTRY_W),
      .DEPTH(ROWS * RRM_GROUP_MEMBERS)
  ) u_members (
      .clk    (clk),
      .rd_en  (member_rd_en),
      .rd_addr({member_rd_bank, member_rd_group, member_rd_index}),
      .rd_data(member_entry),
      .wr_en  (member_write),
      .wr_addr({tbl_wr_bank, write_group, write_member}),
      .wr_data({write_valid_bit, write_member_die})
  );

  assign member_valid = member_entry[RRM_DIE_W];
  assign member_die   = member_entry[0+:RRM_DIE_W];

  // GROUP SUMMARIES
  reg  [RRM_GROUP_MEMBERS-1:0] members_reg[0:ROWS-1];
  reg  [RRM_GROUP_MEMBERS-1:0] bad_reg    [0:ROWS-1];
  wire [                  4:0] write_row;

  assign write_row = {tbl_wr_bank, write_group};

  integer row;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        members_reg[row] <= {RRM_GROUP_MEMBERS{1'b0}};
        bad_reg[row]     <= {RRM_GROUP_MEMBERS{1'b0}};
      end
    end else if (member_write) begin
      members_reg[write_row][write_member] <= write_valid_bit;
      bad_reg[write_row][write_member]     <= write_member_bad;
    end
  end

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_summary
      wire [4:0] summary_row;
      assign summary_row = {summary_bank[port], summary_group[4*port+:4]};
      assign summary_members[16*port+:16] = members_reg[summary_row];
      assign summary_bad[port] = |bad_reg[summary_row];
    end
  endgenerate

endmodule
