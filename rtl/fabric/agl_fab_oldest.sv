// ============================================================================
// agl_fab_oldest.sv : pipelined oldest-entry tournament tree
// ============================================================================

`include "agl_assert.svh"

module agl_fab_oldest
  import agl_pkg::*;
#(
    parameter  int unsigned ENTRIES          = 384,
    parameter  int unsigned LEVELS_PER_STAGE = 2,
    localparam int unsigned INDEX_WIDTH      = $clog2(ENTRIES),
    localparam int unsigned LEVELS           = INDEX_WIDTH
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [    ENTRIES-1:0] valid_i,
    input  age_t                   age_i  [ENTRIES],
    output logic                   valid_o,
    output logic [INDEX_WIDTH-1:0] index_o,
    output age_t                   age_o
);

  localparam int unsigned LEAVES = 1 << LEVELS;

  // Level 0 holds the leaves and level LEVELS the root. A register follows
  // every LEVELS_PER_STAGE levels of compare and always the root, so the
  // result reflects the inputs of ceil(LEVELS / LEVELS_PER_STAGE) cycles ago. On equal ages the
  // lower index wins.

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;

    logic                   valid[NODES];
    age_t                   age  [NODES];
    logic [INDEX_WIDTH-1:0] index[NODES];

    if (level == 0) begin : g_leaf
      always_comb begin
        for (int unsigned n = 0; n < NODES; n++) begin
          if (n < ENTRIES) begin
            valid[n] = valid_i[n];
            age[n]   = age_i[n];
          end else begin
            valid[n] = 1'b0;
            age[n]   = '0;
          end
          index[n] = INDEX_WIDTH'(n);
        end
      end
    end else begin : g_node
      localparam bit REGISTERED = ((level % LEVELS_PER_STAGE) == 0) || (level == LEVELS);

      logic                   valid_d[NODES];
      age_t                   age_d  [NODES];
      logic [INDEX_WIDTH-1:0] index_d[NODES];

      // pairwise compare
      always_comb begin
        for (int unsigned n = 0; n < NODES; n++) begin
          logic take_right;
          take_right = g_level[level-1].valid[2*n+1] &&
              (!g_level[level-1].valid[2*n] ||
               age_lt(g_level[level-1].age[2*n+1], g_level[level-1].age[2*n]));
          valid_d[n] = g_level[level-1].valid[2*n] || g_level[level-1].valid[2*n+1];
          age_d[n] = take_right ? g_level[level-1].age[2*n+1] : g_level[level-1].age[2*n];
          index_d[n] = take_right ? g_level[level-1].index[2*n+1] : g_level[level-1].index[2*n];
        end
      end

      if (REGISTERED) begin : g_reg
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            for (int unsigned n = 0; n < NODES; n++) begin
              valid[n] <= 1'b0;
            end
          end else begin
            valid <= valid_d;
          end
        end

        always_ff @(posedge clk_i) begin
          age   <= age_d;
          index <= index_d;
        end
      end else begin : g_comb
        assign valid = valid_d;
        assign age   = age_d;
        assign index = index_d;
      end
    end
  end

  assign valid_o = g_level[LEVELS].valid[0];
  assign index_o = g_level[LEVELS].index[0];
  assign age_o   = g_level[LEVELS].age[0];

  `AGL_ASSERT(a_index_in_range, valid_o |-> (32'(index_o) < ENTRIES))

endmodule
