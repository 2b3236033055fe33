// Single-port RAM. Arrays up to FLOP_MAX_BITS stay in flops, larger ones are
// tiled in depth and width onto the macro shape whose tiles, with their
// placement halos, take the least area. Read data appears one cycle after a
// read and holds until the next read, also across writes. The macros do not
// hold their output across a write, so a hold register sits behind the tiles.
// With GROUP_ROWS set, the request is registered once for every group of that
// many macro rows, which keeps wide nets off the macro pins and adds a cycle
// to every access. Enables and the read flags take the reset, addresses and
// data do not.
module fbk_ram_1p #(
    parameter  int unsigned DEPTH      = 256,
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned GROUP_ROWS = 0,
    localparam int unsigned ADDR_W     = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "fbk_assert.svh"

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned NUM_KINDS = 15;
  // Placement halo around every macro, in units of 10 nm
  localparam longint unsigned HALO = 200;
  localparam bit IN_REG = GROUP_ROWS > 0;

  // Macro shapes
  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 64;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 512;
      12: return 64;
      13: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      0: return 39;
      1: return 256;
      2: return 32;
      3: return 34;
      4: return 64;
      5: return 256;
      6: return 28;
      7: return 25;
      8: return 21;
      9: return 128;
      10: return 64;
      11: return 8;
      12: return 22;
      13: return 20;
      default: return 46;
    endcase
  endfunction

  // Footprints from the platform LEF, in units of 10 nm
  function automatic longint unsigned kind_size_x(input int unsigned kind);
    case (kind)
      0: return 2033;
      1: return 3325;
      2: return 836;
      3: return 893;
      4: return 1672;
      5: return 3325;
      6: return 1463;
      7: return 1311;
      8: return 551;
      9: return 1672;
      10: return 1672;
      11: return 418;
      12: return 589;
      13: return 532;
      default: return 608;
    endcase
  endfunction

  function automatic longint unsigned kind_size_y(input int unsigned kind);
    case (kind)
      0: return 16660;
      1: return 8400;
      2: return 4200;
      3: return 4200;
      4: return 2160;
      5: return 4680;
      6: return 600;
      7: return 600;
      8: return 1120;
      9: return 8400;
      10: return 4200;
      11: return 4200;
      12: return 1120;
      13: return 1120;
      default: return 1120;
    endcase
  endfunction

  // Shape table for the choice
  function automatic fbk_ram_pkg::shape_table_t shape_table();
    fbk_ram_pkg::shape_table_t shapes;
    shapes = '0;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      shapes[kind].depth  = kind_depth(kind);
      shapes[kind].width  = kind_width(kind);
      shapes[kind].size_x = 32'(kind_size_x(kind));
      shapes[kind].size_y = 32'(kind_size_y(kind));
    end
    return shapes;
  endfunction

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic mem_en;
    logic mem_we;
    logic [ADDR_W-1:0] mem_addr;
    logic [WIDTH-1:0] mem_wdata;

    if (IN_REG) begin : g_in_reg
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          mem_en <= 1'b0;
          mem_we <= 1'b0;
        end else begin
          mem_en <= en_i;
          mem_we <= we_i;
        end
      end

      always_ff @(posedge clk_i) begin
        mem_addr  <= addr_i;
        mem_wdata <= wdata_i;
      end
    end else begin : g_in_wire
      assign mem_en = en_i;
      assign mem_we = we_i;
      assign mem_addr = addr_i;
      assign mem_wdata = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (mem_en && mem_we) mem_q[mem_addr] <= mem_wdata;
      if (mem_en && !mem_we) rdata_q <= mem_q[mem_addr];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam int unsigned KIND = fbk_ram_pkg::best_shape(
        shape_table(), NUM_KINDS, DEPTH, WIDTH, HALO
    );
    localparam int unsigned TILE_DEPTH = kind_depth(KIND);
    localparam int unsigned TILE_WIDTH = kind_width(KIND);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;
    localparam int unsigned GROUP_SIZE = IN_REG ? GROUP_ROWS : ROWS;
    localparam int unsigned GROUPS = (ROWS + GROUP_SIZE - 1) / GROUP_SIZE;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] tile_rdata[2**ROW_W];
    logic [ROWS-1:0] row_ce;
    logic [ROWS-1:0] tile_ce;
    logic [ROWS-1:0] tile_we;
    logic [TILE_ADDR_W-1:0] tile_row_addr[ROWS];
    logic [PAD_W-1:0] tile_wdata[ROWS];
    logic tile_read;
    logic [ROW_W-1:0] tile_read_row;
    logic [ROW_W-1:0] row_q;
    logic fresh_q;
    logic [WIDTH-1:0] hold_q;
    logic [WIDTH-1:0] read_word;

    assign wdata_pad = PAD_W'(wdata_i);

    if (ROWS > 1) begin : g_row
      assign tile_addr = addr_i[TILE_ADDR_W-1:0];
      assign row = addr_i[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr_i);
      assign row = '0;
    end

    // Unused rows read as zero to keep the row mux a power of two
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_spare_rows
      assign tile_rdata[r] = '0;
    end

    // Row enables
    for (genvar r = 0; r < ROWS; r++) begin : g_row_ce
      assign row_ce[r] = en_i && (row == ROW_W'($unsigned(r)));
    end

    // Request registers, one set per group of rows
    for (genvar g = 0; g < GROUPS; g++) begin : g_groups
      localparam int unsigned FIRST = g * GROUP_SIZE;
      localparam int unsigned COUNT = (ROWS - FIRST < GROUP_SIZE) ? ROWS - FIRST : GROUP_SIZE;

      logic [COUNT-1:0] ce;
      logic we;
      logic [TILE_ADDR_W-1:0] addr;
      logic [PAD_W-1:0] wdata;

      // The groups hold equal values, so keep stops synthesis from joining
      // their registers back into one that drives every macro.
      if (IN_REG) begin : g_in_reg
        (* keep *)
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            ce <= '0;
            we <= 1'b0;
          end else begin
            ce <= row_ce[FIRST+:COUNT];
            we <= we_i;
          end
        end

        (* keep *)
        always_ff @(posedge clk_i) begin
          addr  <= tile_addr;
          wdata <= wdata_pad;
        end
      end else begin : g_in_wire
        assign ce = row_ce[FIRST+:COUNT];
        assign we = we_i;
        assign addr = tile_addr;
        assign wdata = wdata_pad;
      end

      for (genvar i = 0; i < COUNT; i++) begin : g_member
        assign tile_ce[FIRST+i] = ce[i];
        assign tile_we[FIRST+i] = we;
        assign tile_row_addr[FIRST+i] = addr;
        assign tile_wdata[FIRST+i] = wdata;
      end
    end

    // Tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic ce;
      logic we;
      logic [TILE_ADDR_W-1:0] addr;

      assign ce   = tile_ce[r];
      assign we   = tile_we[r];
      assign addr = tile_row_addr[r];

      for (genvar c = 0; c < COLS; c++) begin : g_cols
        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] rd;

        assign wd = tile_wdata[r][c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = rd;

        case (KIND)
          0: begin : g_m
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_m
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_m
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_m
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_m
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_m
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_m
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_m
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          8: begin : g_m
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          9: begin : g_m
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          10: begin : g_m
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          11: begin : g_m
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          12: begin : g_m
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          13: begin : g_m
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_m
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    // Read row and hold
    if (IN_REG) begin : g_read_reg
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) tile_read <= 1'b0;
        else tile_read <= en_i && !we_i;
      end

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) tile_read_row <= row;
      end
    end else begin : g_read_wire
      assign tile_read = en_i && !we_i;
      assign tile_read_row = row;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) fresh_q <= 1'b0;
      else fresh_q <= tile_read;
    end

    always_ff @(posedge clk_i) begin
      if (tile_read) row_q <= tile_read_row;
      hold_q <= rdata_o;
    end

    assign read_word = tile_rdata[row_q][WIDTH-1:0];
    assign rdata_o   = fresh_q ? read_word : hold_q;

  end

  `FBK_ASSERT(a_addr_in_range, en_i |-> 32'(addr_i) < DEPTH, clk_i, rst_ni)

endmodule
