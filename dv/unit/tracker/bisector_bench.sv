// A new pair of centroids into one bisector every cycle, checked against the reference recipe

module bisector_bench
  import aq_pkg::*;
  import tracker_ref_pkg::*;
#(
    parameter int VECTORS = 50000
) (
    output bit done_o,
    output int errors_o
);

  localparam int Depth = 10;
  localparam int MaxShift = IQ_WIDTH + 1 - COEF_WIDTH;

  logic clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  always #1 clk = ~clk;

  centroid_t                             u;
  centroid_t                             v;
  coef_t                                 margin;
  logic      [THRESHOLD_SHIFT_WIDTH-1:0] shift;
  coef_t                                 a;
  coef_t                                 b;
  coef_t                                 c;
  logic                                  saturate;

  aq_track_bisector #(
      .BISECTOR_DEPTH(Depth)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .u_i       (u),
      .v_i       (v),
      .margin_i  (margin),
      .shift_i   (shift),
      .a_o       (a),
      .b_o       (b),
      .c_o       (c),
      .saturate_o(saturate)
  );

  int errors = 0;
  int checks = 0;

  // Coverage of the recipe's corners
  int seen_p[MaxShift + 1];
  int seen_saturate_high;
  int seen_saturate_low;
  int seen_shift_zero;
  int seen_shift_max;
  int seen_margin_min;
  int seen_margin_max;
  int seen_equal;
  int seen_fit_edge;

  // Values with most weight on the edges of the 32-bit range
  function automatic iq_t draw_value();
    case ($urandom_range(
        0, 9
    ))
      0: return iq_t'(32'h8000_0000);
      1: return iq_t'(32'h7fff_ffff);
      2: return iq_t'($urandom_range(0, 2000)) - iq_t'(1000);
      3: return iq_t'($urandom) >>> $urandom_range(0, 31);
      default: return iq_t'($urandom);
    endcase
  endfunction

  // v away from u by a difference that needs exactly the shift target
  function automatic iq_t near(iq_t base, int target);
    longint span;
    longint offset;
    if (target == 0) begin
      span = 32767;
    end else begin
      span = (longint'(1) <<< (target + 15)) - 1;
    end
    offset = longint'($urandom) % (span + 1);
    if ($urandom_range(0, 1) == 1) begin
      offset = -offset;
    end
    return iq_t'(longint'(base) + offset);
  endfunction

  task automatic draw();
    u.i = draw_value();
    u.q = draw_value();
    case ($urandom_range(
        0, 5
    ))
      0: v = u;
      1: begin
        automatic int target = $urandom_range(0, MaxShift - 1);
        v.i = near(u.i, target);
        v.q = near(u.q, target);
      end
      2: begin
        v.i = draw_value();
        v.q = u.q;
      end
      default: begin
        v.i = draw_value();
        v.q = draw_value();
      end
    endcase
    case ($urandom_range(
        0, 5
    ))
      0: margin = coef_t'(16'h8000);
      1: margin = coef_t'(16'h7fff);
      2: margin = '0;
      default: margin = coef_t'($urandom);
    endcase
    case ($urandom_range(
        0, 5
    ))
      0: shift = '0;
      1: shift = '1;
      default: shift = THRESHOLD_SHIFT_WIDTH'($urandom);
    endcase
  endtask

  typedef struct {
    centroid_t u;
    centroid_t v;
    coef_t margin;
    int shift;
  } vector_t;

  vector_t sent[$];

  task automatic check_output(vector_t vector);
    line_t expect_line;
    expect_line = bisector(
        longint'(vector.u.i),
        longint'(vector.u.q),
        longint'(vector.v.i),
        longint'(vector.v.q),
        longint'(vector.margin),
        vector.shift
    );
    checks++;
    if (saturate !== expect_line.saturate || a !== coef_t'(expect_line.a)
        || b !== coef_t'(expect_line.b)
        || (!expect_line.saturate && c !== coef_t'(expect_line.c))) begin
      errors++;
      if (errors <= 20) begin
        $error("bisector: u (%0d, %0d) v (%0d, %0d) m %0d s %0d gave a %0d b %0d c %0d sat %b, %s",
               vector.u.i, vector.u.q, vector.v.i, vector.v.q, vector.margin, vector.shift, a, b,
               c, saturate, $sformatf("expected a %0d b %0d c %0d sat %b", expect_line.a,
                                      expect_line.b, expect_line.c, expect_line.saturate));
      end
    end
    seen_p[expect_line.p]++;
    if (expect_line.saturate && expect_line.c > CoefMax) seen_saturate_high++;
    if (expect_line.saturate && expect_line.c < CoefMin) seen_saturate_low++;
    if (vector.shift == 0) seen_shift_zero++;
    if (vector.shift == 31) seen_shift_max++;
    if (vector.margin == coef_t'(16'h8000)) seen_margin_min++;
    if (vector.margin == coef_t'(16'h7fff)) seen_margin_max++;
    if (vector.u == vector.v) seen_equal++;
    if (!expect_line.saturate && (expect_line.c == CoefMax || expect_line.c == CoefMin)) begin
      seen_fit_edge++;
    end
  endtask

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("bisector: %s", what);
    end
  endtask

  // C on either edge of the 16-bit range and one step beyond it, at s = 0
  task automatic edge_vectors();
    vector_t vector;
    int u_i[4] = '{0, 0, -1, -3};
    int v_i[4] = '{2, 2, 1, -1};
    int margins[4] = '{32765, 32766, -32768, -32765};
    for (int n = 0; n < 4; n++) begin
      vector.u = '0;
      vector.v = '0;
      vector.u.i = iq_t'(u_i[n]);
      vector.v.i = iq_t'(v_i[n]);
      vector.margin = coef_t'(margins[n]);
      vector.shift = 0;
      sent.push_back(vector);
    end
  endtask

  initial begin
    vector_t vector;
    line_t   spec_line;

    done_o = 1'b0;
    errors_o = 0;
    u = '0;
    v = '0;
    margin = '0;
    shift = '0;

    // The examples of the specification, for the reference itself
    spec_line = bisector(1000, 0, 3000, 0, 0, 0);
    expect_true(
        spec_line.a == 2000 && spec_line.b == 0 && spec_line.p == 0
                && spec_line.product == 8000000 && spec_line.rounded == 4000000
                && spec_line.saturate,
        "reference misses the example at s = 0");
    spec_line = bisector(1000, 0, 3000, 0, 0, 8);
    expect_true(spec_line.rounded == 15625 && spec_line.c == 15625 && !spec_line.saturate,
                "reference misses the example at s = 8");
    expect_true(moved(100, 103, 1) == 102 && moved(100, 97, 1) == 99,
                "reference misses the update examples");
    spec_line = bisector(-(longint'(1) <<< 31), 0, (longint'(1) <<< 31) - 1, 0, 0, 31);
    expect_true(spec_line.p == 17 && spec_line.a == 32767, "reference misses p = 17");

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    edge_vectors();
    for (int n = 0; n < VECTORS + Depth; n++) begin
      @(negedge clk);
      if (n >= Depth) begin
        check_output(sent.pop_front());
      end
      if (n < VECTORS) begin
        if (n < 4) begin
          vector = sent[n];
          u = vector.u;
          v = vector.v;
          margin = vector.margin;
          shift = THRESHOLD_SHIFT_WIDTH'(vector.shift);
        end else begin
          draw();
          vector.u = u;
          vector.v = v;
          vector.margin = margin;
          vector.shift = int'(shift);
          sent.push_back(vector);
        end
      end
    end

    for (int p = 0; p <= MaxShift; p++) begin
      expect_true(seen_p[p] > 0, $sformatf("no pair with p = %0d", p));
    end
    expect_true(seen_saturate_high > 0 && seen_saturate_low > 0, "no saturation on both sides");
    expect_true(seen_shift_zero > 0 && seen_shift_max > 0, "no s of 0 and 31");
    expect_true(seen_margin_min > 0 && seen_margin_max > 0, "no extreme margins");
    expect_true(seen_equal > 0, "no equal centroids");
    expect_true(seen_fit_edge > 0, "no c on the edge of the range");

    $display("bisector_bench: %0d checks, %0d errors", checks, errors);
    $display("  saturated high %0d low %0d, equal %0d, c on the edge %0d", seen_saturate_high,
             seen_saturate_low, seen_equal, seen_fit_edge);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
