// Bitonic selection network over the 2L child keys, one register stepped in place.
module atl_path_sort #(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned KEY_WIDTH = 17
) (
    input logic clk,
    input logic load,  // children of a fork, pairs already in order
    input logic step_one,
    input logic step_two,
    input logic step_three,
    input logic [2*L_MAX-1:0][KEY_WIDTH-1:0] load_key,
    output logic [2*L_MAX-1:0][KEY_WIDTH-1:0] key_next  // register input, for early decoding
);

  localparam int unsigned KeyNum = 2 * L_MAX;

  logic [KeyNum-1:0][KEY_WIDTH-1:0] key;

  typedef logic [KEY_WIDTH-1:0] key_t;
  typedef key_t [3:0] quad_t;
  typedef logic [3:0][1:0] lane_map_t;
  typedef logic [3:0][3:0] less_t;

  // COMPARE-EXCHANGE ON FOUR LANES
  function automatic lane_map_t exchange(lane_map_t source, less_t less, int unsigned low,
                                         int unsigned high);
    lane_map_t result;
    result = source;
    if (less[source[high]][source[low]]) begin
      result[low]  = source[high];
      result[high] = source[low];
    end
    return result;
  endfunction

  // Two network stages on a group of four keys. Only the six lane compares are built, and
  // the second stage reads them through the lane map left by the first.
  function automatic quad_t order_quad(quad_t keys, logic flip_first);
    less_t less;
    lane_map_t source;
    quad_t result;

    less = '0;
    for (int unsigned x = 0; x < 4; x++) begin
      for (int unsigned y = x + 1; y < 4; y++) begin
        less[x][y] = keys[x] < keys[y];
        less[y][x] = !less[x][y];
      end
    end

    for (int unsigned lane = 0; lane < 4; lane++) source[lane] = 2'(lane);
    if (flip_first) begin
      source = exchange(source, less, 0, 3);
      source = exchange(source, less, 1, 2);
      source = exchange(source, less, 0, 1);
      source = exchange(source, less, 2, 3);
    end else begin
      source = exchange(source, less, 0, 1);
      source = exchange(source, less, 2, 3);
      source = exchange(source, less, 0, 3);
      source = exchange(source, less, 1, 2);
    end

    for (int unsigned lane = 0; lane < 4; lane++) result[lane] = keys[source[lane]];
    return result;
  endfunction

  // STEP ONE, SORTED FOURS
  key_t [KeyNum-1:0] key_one;

  always_comb begin
    quad_t quad;
    key_one = key;
    for (int unsigned group = 0; group < KeyNum / 4; group++) begin
      for (int unsigned lane = 0; lane < 4; lane++) quad[lane] = key[4*group+lane];
      quad = order_quad(quad, 1'b1);
      for (int unsigned lane = 0; lane < 4; lane++) key_one[4*group+lane] = quad[lane];
    end
  end

  // STEP TWO, FIRST TWO STAGES OF THE EIGHT-SORT
  localparam int unsigned LaneEven[4] = '{0, 2, 5, 7};
  localparam int unsigned LaneOdd[4] = '{1, 3, 4, 6};

  key_t [KeyNum-1:0] key_two;

  if (KeyNum >= 8) begin : g_two
    always_comb begin
      quad_t quad;
      key_two = key;
      for (int unsigned half = 0; half < KeyNum / 8; half++) begin
        for (int unsigned lane = 0; lane < 4; lane++) quad[lane] = key[8*half+LaneEven[lane]];
        quad = order_quad(quad, 1'b1);
        for (int unsigned lane = 0; lane < 4; lane++) key_two[8*half+LaneEven[lane]] = quad[lane];

        for (int unsigned lane = 0; lane < 4; lane++) quad[lane] = key[8*half+LaneOdd[lane]];
        quad = order_quad(quad, 1'b1);
        for (int unsigned lane = 0; lane < 4; lane++) key_two[8*half+LaneOdd[lane]] = quad[lane];
      end
    end
  end else begin : g_no_two
    assign key_two = key;
  end

  // STEP THREE, LAST EIGHT-SORT STAGE AND THE 16-KEY HALF CLEANER
  key_t [KeyNum-1:0] key_three;

  if (KeyNum == 16) begin : g_three
    always_comb begin
      quad_t quad;
      key_three = key;
      for (int unsigned group = 0; group < 4; group++) begin
        quad[0] = key[2*group];
        quad[1] = key[2*group+1];
        quad[2] = key[14-2*group];
        quad[3] = key[15-2*group];
        quad = order_quad(quad, 1'b0);
        key_three[2*group] = quad[0];
        key_three[2*group+1] = quad[1];
        key_three[14-2*group] = quad[2];
        key_three[15-2*group] = quad[3];
      end
    end
  end else begin : g_no_three
    assign key_three = key;
  end

  // KEY REGISTER
  always_comb begin
    if (load) key_next = load_key;
    else if (step_one) key_next = key_one;
    else if (step_two) key_next = key_two;
    else if (step_three) key_next = key_three;
    else key_next = key;
  end

  always_ff @(posedge clk) begin
    if (load || step_one || step_two || step_three) key <= key_next;
  end

endmodule
