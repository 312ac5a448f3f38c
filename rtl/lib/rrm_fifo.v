// First-word-fall-through FIFO, in flops when small and in a 1R1W RAM with a prefetch stage when large.
module rrm_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer FLOP_BITS = 4096,
    parameter integer LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [LEVEL_W-1:0] level
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH[LEVEL_W-1:0];
  localparam [PTR_W:0] DEPTH_LIMIT = DEPTH[PTR_W:0];

  wire push;
  wire pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops

      // FLOP STORAGE
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [PTR_W-1:0] wr_ptr_reg;
      reg [PTR_W-1:0] rd_ptr_reg;
      reg [LEVEL_W-1:0] count_reg;

      always @(posedge clk) begin
        if (push) begin
          mem_reg[wr_ptr_reg] <= in_data;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          count_reg  <= {LEVEL_W{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
          count_reg <= count_reg + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};
        end
      end

      assign in_ready  = (count_reg != FULL_LEVEL);
      assign out_valid = (count_reg != {LEVEL_W{1'b0}});
      assign out_data  = ({1'b0, rd_ptr_reg} < DEPTH_LIMIT) ? mem_reg[rd_ptr_reg] : {WIDTH{1'b0}};
      assign level     = count_reg;

    end else begin : g_ram

      // RAM STORAGE
      reg  [  PTR_W-1:0] wr_ptr_reg;
      reg  [  PTR_W-1:0] fetch_ptr_reg;
      reg  [LEVEL_W-1:0] ram_count_reg;
      reg  [LEVEL_W-1:0] total_reg;
      reg                pending_reg;
      reg  [        1:0] out_count_reg;
      reg  [  WIDTH-1:0] out_data_reg    [0:1];
      wire [  WIDTH-1:0] ram_rd_data;
      wire               fetch;
      wire [        1:0] out_count_after;

      // Keep at most two words in the output stage, counting the read in flight.
      assign out_count_after = out_count_reg + {1'b0, pending_reg} - {1'b0, pop};
      assign fetch = (ram_count_reg != {LEVEL_W{1'b0}}) &&
                     (out_count_reg + {1'b0, pending_reg} <= 2'd1 + {1'b0, pop});

      rrm_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk    (clk),
          .rd_en  (fetch),
          .rd_addr(fetch_ptr_reg),
          .rd_data(ram_rd_data),
          .wr_en  (push),
          .wr_addr(wr_ptr_reg),
          .wr_data(in_data)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg    <= {PTR_W{1'b0}};
          fetch_ptr_reg <= {PTR_W{1'b0}};
          ram_count_reg <= {LEVEL_W{1'b0}};
          total_reg     <= {LEVEL_W{1'b0}};
          pending_reg   <= 1'b0;
          out_count_reg <= 2'd0;
        end else begin
          if (push) begin
            wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (fetch) begin
            fetch_ptr_reg <= (fetch_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : fetch_ptr_reg + 1'b1;
          end
          ram_count_reg <= ram_count_reg + {{(LEVEL_W - 1) {1'b0}}, push} -
              {{(LEVEL_W - 1) {1'b0}}, fetch};
          total_reg <= total_reg + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};
          pending_reg <= fetch;
          out_count_reg <= out_count_after;
        end
      end

      // Output stage shifts on pop and appends the word read last cycle.
      always @(posedge clk) begin
        if (pop) begin
          out_data_reg[0] <= out_data_reg[1];
        end
        if (pending_reg) begin
          if (out_count_reg - {1'b0, pop} == 2'd0) begin
            out_data_reg[0] <= ram_rd_data;
          end else begin
            out_data_reg[1] <= ram_rd_data;
          end
        end
      end

      assign in_ready  = (total_reg != FULL_LEVEL);
      assign out_valid = (out_count_reg != 2'd0);
      assign out_data  = out_data_reg[0];
      assign level     = total_reg;

    end
  endgenerate

endmodule
