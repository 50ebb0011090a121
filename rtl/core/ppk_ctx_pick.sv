// Largest-key entry picker, two stages

module ppk_ctx_pick #(
    parameter  int unsigned ENTRIES = 64,
    parameter  int unsigned KEY_W   = 9,
    parameter  int unsigned GROUP   = 8,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [ENTRIES-1:0]            candidate,
    input  logic [ENTRIES-1:0][KEY_W-1:0] key,
    output logic                          best_valid,
    output logic [INDEX_W-1:0]            best_index
);

  localparam int unsigned GROUPS = ENTRIES / GROUP;
  localparam int unsigned NODE_W = 1 + KEY_W + INDEX_W;

  typedef logic [NODE_W-1:0] node_t;

  node_t [GROUPS-1:0] group_best_q;
  node_t              best_q;

  // A node is {valid, key, index}; keep the left one on a tie so the lower index wins
  function automatic node_t better(input node_t left, input node_t right);
    logic left_valid;
    logic right_valid;
    logic [KEY_W-1:0] left_key;
    logic [KEY_W-1:0] right_key;
    left_valid = left[NODE_W-1];
    right_valid = right[NODE_W-1];
    left_key = left[NODE_W-2:INDEX_W];
    right_key = right[NODE_W-2:INDEX_W];
    if (right_valid && (!left_valid || (right_key > left_key))) begin
      return right;
    end
    return left;
  endfunction

  // Reduce each group of entries
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    node_t [2*GROUP-2:0] node;

    always_comb begin
      for (int leaf = 0; leaf < GROUP; leaf++) begin
        node[GROUP-1+leaf] = {
          candidate[group*GROUP+leaf], key[group*GROUP+leaf], INDEX_W'(group * GROUP + leaf)
        };
      end
      for (int inner = GROUP - 2; inner >= 0; inner--) begin
        node[inner] = better(node[2*inner+1], node[2*inner+2]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_best_q[group] <= '0;
      end else begin
        group_best_q[group] <= node[0];
      end
    end
  end

  // Reduce the group winners
  if (GROUPS > 1) begin : g_final
    node_t [2*GROUPS-2:0] node;

    always_comb begin
      for (int leaf = 0; leaf < GROUPS; leaf++) begin
        node[GROUPS-1+leaf] = group_best_q[leaf];
      end
      for (int inner = GROUPS - 2; inner >= 0; inner--) begin
        node[inner] = better(node[2*inner+1], node[2*inner+2]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        best_q <= '0;
      end else begin
        best_q <= node[0];
      end
    end
  end else begin : g_single
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        best_q <= '0;
      end else begin
        best_q <= group_best_q[0];
      end
    end
  end

  assign best_valid = best_q[NODE_W-1];
  assign best_index = best_q[INDEX_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  // The winning key is only needed inside the tree
  logic [KEY_W-1:0] unused_key;
  assign unused_key = best_q[NODE_W-2:INDEX_W];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
