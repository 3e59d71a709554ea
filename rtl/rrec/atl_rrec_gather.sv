// Gather of a DCI or PBCH job, listing the candidate's REG bundles in frequency order.
module atl_rrec_gather
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic accept,
    input logic check,
    input logic setup,
    input logic ranking,
    input logic reading,
    input coreset_t geometry,
    input cce_t job_first_cce,
    input al_e job_al,

    output logic setup_first,
    output logic setup_last,
    output logic rank_last,
    output logic last_read,
    output store_addr_t read_addr,
    output store_addr_t word_base,  // first word of the candidate
    output cce_t start_cce
);

  localparam int unsigned BundleMax = 48;  // AL 16 with two-REG bundles
  localparam int unsigned BundleWidth = 6;
  localparam int unsigned PosWidth = 9;  // bundle positions, up to 384 per CORESET
  localparam int unsigned ShiftStepsPerCycle = 3;
  localparam int unsigned SetupLast = 3;

  // Division by R (2, 3 or 6) for values below 512, with x/3 taken as (171x) >> 9.
  function automatic logic [PosWidth-1:0] divide_by_r(logic [PosWidth-1:0] x, logic [2:0] r);
    logic [PosWidth-1:0] half_x;
    logic [PosWidth+8:0] product;
    half_x = x >> 1;
    case (r)
      3'd2: return half_x;
      3'd3: product = (PosWidth + 9)'(x) * (PosWidth + 9)'(171);
      default: product = (PosWidth + 9)'(half_x) * (PosWidth + 9)'(171);
    endcase
    return PosWidth'(product >> 9);
  endfunction

  function automatic logic [PosWidth-1:0] times_small(logic [PosWidth-1:0] x, logic [2:0] factor);
    case (factor)
      3'd2: return x << 1;
      3'd3: return x + (x << 1);
      3'd4: return x << 2;
      3'd5: return (x << 2) + x;
      3'd6: return (x << 2) + (x << 1);
      default: return x;
    endcase
  endfunction

  // GEOMETRY
  logic [2:0] bundle;  // REGs per bundle, 6 when not interleaved
  logic [2:0] per_cce;  // bundles per CCE, 6/B
  logic [2:0] regs_per_symbol;  // B/D
  logic [PosWidth-1:0] bundle_count;  // of the CORESET
  logic [PosWidth-1:0] first_bundle;
  logic [BundleWidth-1:0] candidate_bundles;

  assign bundle = geometry.interleaved ? geometry.bundle : 3'd6;
  assign start_cce = geometry.store_base + job_first_cce;

  always_comb begin
    case (bundle)
      3'd2: per_cce = 3'd3;
      3'd3: per_cce = 3'd2;
      default: per_cce = 3'd1;
    endcase

    case ({
      bundle, geometry.duration
    })
      {3'd2, 2'd1} : regs_per_symbol = 3'd2;
      {3'd6, 2'd1} : regs_per_symbol = 3'd6;
      {3'd6, 2'd2} : regs_per_symbol = 3'd3;
      {3'd6, 2'd3} : regs_per_symbol = 3'd2;
      default: regs_per_symbol = 3'd1;  // B equal to D
    endcase
  end

  always_ff @(posedge clk) begin
    if (check) begin
      bundle_count <= times_small(PosWidth'(geometry.cce_count), per_cce);
      first_bundle <= times_small(PosWidth'(job_first_cce), per_cce);
      candidate_bundles <= BundleWidth'(times_small(PosWidth'(al_cces(job_al)), per_cce));
      word_base <= store_addr_t'(start_cce) * store_addr_t'(RegsPerCce);
    end
  end

  // INTERLEAVER SETUP
  // n_shift mod (bundle count) by restoring division, three compare-subtract steps a cycle.
  logic [1:0] setup_step;
  logic [PosWidth-1:0] shift_rem;
  logic [PosWidth-1:0] columns;  // C
  logic [PosWidth-1:0] column;  // c of the current bundle
  logic [2:0] row;  // r of the current bundle
  logic [PosWidth-1:0] row_offset;  // r x C of the first bundle
  logic [PosWidth-1:0] column_pos;  // (c + n_shift) mod count
  logic [PosWidth-1:0] bundle_pos;  // f(x)

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_step <= '0;
    end else if (setup) begin
      setup_step <= setup_step + 1'b1;
    end else begin
      setup_step <= '0;
    end
  end

  assign setup_first = setup_step == '0;
  assign setup_last  = setup_step == 2'(SetupLast);

  logic [PosWidth-1:0] shift_next;
  logic [PosWidth-1:0] first_column;
  logic [PosWidth-1:0] start_column_pos;
  logic [PosWidth-1:0] start_bundle_pos;
  logic [PosWidth-1:0] next_column_pos;
  logic [PosWidth-1:0] next_row_pos;

  function automatic logic [PosWidth-1:0] wrap(logic [PosWidth:0] sum, logic [PosWidth-1:0] count);
    return (sum >= {1'b0, count}) ? PosWidth'(sum - {1'b0, count}) : PosWidth'(sum);
  endfunction

  always_comb begin
    shift_next = shift_rem;
    for (int i = 0; i < ShiftStepsPerCycle; i++) begin
      int unsigned bit_pos;
      logic [2*PosWidth-1:0] divisor;
      bit_pos = PosWidth - 1 - ShiftStepsPerCycle * int'(setup_step) - i;
      divisor = (2 * PosWidth)'(bundle_count) << bit_pos;
      if ((2 * PosWidth)'(shift_next) >= divisor) begin
        shift_next = PosWidth'((2 * PosWidth)'(shift_next) - divisor);
      end
    end
  end

  assign first_column = divide_by_r(first_bundle, geometry.r);
  assign start_column_pos = wrap({1'b0, column} + {1'b0, shift_rem}, bundle_count);
  assign start_bundle_pos = wrap({1'b0, start_column_pos} + {1'b0, row_offset}, bundle_count);
  assign next_column_pos = wrap({1'b0, column_pos} + 1'b1, bundle_count);
  assign next_row_pos = wrap({1'b0, bundle_pos} + {1'b0, columns}, bundle_count);

  always_ff @(posedge clk) begin
    if (check) shift_rem <= geometry.shift;
    else if (setup && !setup_last) shift_rem <= shift_next;
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      case (setup_step)
        2'd0: begin
          columns <= divide_by_r(bundle_count, geometry.r);
          column <= first_column;
          row <= 3'(first_bundle - times_small(first_column, geometry.r));
        end
        2'd1: begin
          row_offset <= '0;
          for (int i = 1; i < 6; i++) begin
            if (row == 3'(i)) row_offset <= times_small(columns, 3'(i));
          end
        end
        default: begin
          column_pos <= start_column_pos;
          bundle_pos <= start_bundle_pos;
        end
      endcase
    end else if (ranking) begin
      if (row == geometry.r - 1'b1) begin
        row <= '0;
        column <= column + 1'b1;
        column_pos <= next_column_pos;
        bundle_pos <= next_column_pos;
      end else begin
        row <= row + 1'b1;
        bundle_pos <= next_row_pos;
      end
    end
  end

  // BUNDLE RANKING
  // Each new position goes into a sorted list. Every entry compares itself with it in
  // parallel, and the entries above it move up by one.
  logic [BundleWidth-1:0] rank_count;
  logic [PosWidth-1:0] new_pos;
  logic [BundleMax-1:0] sorted_used;
  logic [BundleMax-1:0][PosWidth-1:0] sorted_pos;
  logic [BundleMax-1:0][BundleWidth-1:0] sorted_index;
  logic [BundleMax-1:0] above;

  assign new_pos = geometry.interleaved ? bundle_pos : first_bundle + PosWidth'(rank_count);

  always_comb begin
    for (int i = 0; i < BundleMax; i++) begin
      above[i] = !sorted_used[i] || (sorted_pos[i] > new_pos);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      sorted_used <= '0;
    end else if (ranking) begin
      sorted_used <= {sorted_used[BundleMax-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (ranking) begin
      for (int i = 0; i < BundleMax; i++) begin
        if (above[i]) begin
          if ((i == 0) || !above[i-1]) begin
            sorted_pos[i]   <= new_pos;
            sorted_index[i] <= rank_count;
          end else begin
            sorted_pos[i]   <= sorted_pos[i-1];
            sorted_index[i] <= sorted_index[i-1];
          end
        end
      end
    end
  end

  // BUNDLE COUNT
  always_ff @(posedge clk) begin
    if (!rst_n || setup) rank_count <= '0;
    else if (ranking) rank_count <= rank_count + 1'b1;
  end

  assign rank_last = rank_count == candidate_bundles - 1'b1;

  // READ SEQUENCE
  // Symbol by symbol, bundles in frequency order, the bundle's REGs in that symbol.
  logic [1:0] symbol;
  logic [BundleWidth-1:0] rank;
  logic [2:0] reg_in_symbol;

  assign last_read = (reg_in_symbol == regs_per_symbol - 1'b1)
      && (rank == candidate_bundles - 1'b1)
      && (symbol == geometry.duration - 1'b1);

  always_comb begin
    logic [PosWidth-1:0] bundle_offset;
    logic [PosWidth-1:0] reg_offset;
    bundle_offset = times_small(PosWidth'(sorted_index[rank]), bundle);
    reg_offset = PosWidth'(symbol) + times_small(PosWidth'(reg_in_symbol), 3'(geometry.duration));
    read_addr = word_base + store_addr_t'(bundle_offset) + store_addr_t'(reg_offset);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !reading) begin
      symbol <= '0;
      rank <= '0;
      reg_in_symbol <= '0;
    end else if (reg_in_symbol != regs_per_symbol - 1'b1) begin
      reg_in_symbol <= reg_in_symbol + 1'b1;
    end else begin
      reg_in_symbol <= '0;
      if (rank != candidate_bundles - 1'b1) begin
        rank <= rank + 1'b1;
      end else begin
        rank   <= '0;
        symbol <= symbol + 1'b1;
      end
    end
  end

endmodule
