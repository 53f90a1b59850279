// Reference arithmetic of centroid tracking in plain 64-bit integers

package tracker_ref_pkg;
  import aq_pkg::*;

  localparam longint CoefMin = -32768;
  localparam longint CoefMax = 32767;

  // Pairs (u, v) of boundaries 0, 1 and 2
  localparam int PairU[NUM_BOUNDARIES] = '{0, 1, 0};
  localparam int PairV[NUM_BOUNDARIES] = '{1, 2, 2};

  // One tracked boundary with everything the checks look at
  typedef struct {
    longint a;
    longint b;
    longint c;
    int     p;
    longint product;
    longint rounded;
    bit     saturate;
  } line_t;

  typedef struct {
    line_t         line[NUM_BOUNDARIES];
    boundary_set_t set;
    track_alarm_t  alarm;
  } set_result_t;

  // floor(value / 2^n)
  function automatic longint floor_div(longint value, int n);
    return value >>> n;
  endfunction

  function automatic bit fits16(longint value);
    return value >= CoefMin && value <= CoefMax;
  endfunction

  // New centroid after a result x with gain shift k
  function automatic longint moved(longint centroid, longint x, int k);
    longint diff;
    longint delta;
    diff = x - centroid;
    if (k == 0) begin
      delta = diff;
    end else begin
      delta = floor_div(diff + (longint'(1) <<< (k - 1)), k);
    end
    return centroid + delta;
  endfunction

  // Boundary k from the centroids of u and v, margin m and threshold shift s
  function automatic line_t bisector(longint iu, longint qu, longint iv, longint qv, longint m,
                                     int s);
    line_t  line;
    longint diff_i;
    longint diff_q;
    diff_i = iv - iu;
    diff_q = qv - qu;
    line.p = 0;
    while (!(fits16(
        floor_div(diff_i, line.p)
    ) && fits16(
        floor_div(diff_q, line.p)
    ))) begin
      line.p++;
    end
    line.a = floor_div(diff_i, line.p);
    line.b = floor_div(diff_q, line.p);
    line.product = line.a * (iu + iv) + line.b * (qu + qv);
    line.rounded = floor_div(line.product + (longint'(1) <<< s), s + 1);
    line.c = line.rounded + m;
    line.saturate = !fits16(line.c);
    return line;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // The whole set and its alarm from the centroids and settings read in one cycle
  function automatic set_result_t boundary_set(longint centroid_i[NUM_CENTROIDS],
                                               longint centroid_q[NUM_CENTROIDS], qubit_cfg_t cfg);
    set_result_t result;
    result.alarm = '0;
    for (int k = 0; k < NUM_BOUNDARIES; k++) begin
      result.line[k] = bisector(
          centroid_i[PairU[k]],
          centroid_q[PairU[k]],
          centroid_i[PairV[k]],
          centroid_q[PairV[k]],
          longint'(cfg.track_margin[k]),
          int'(cfg.disc_shift)
      );
      result.set.a[k] = coef_t'(result.line[k].a);
      result.set.b[k] = coef_t'(result.line[k].b);
      result.set.c[k] = coef_t'(result.line[k].c);
      if (result.line[k].saturate) begin
        result.alarm.saturate = 1'b1;
      end
    end
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      if (magnitude(
              centroid_i[j] - longint'(cfg.track_ref[j].i)
          ) > longint'({1'b0, cfg.track_limit_i})) begin
        result.alarm.drift_i = 1'b1;
      end
      if (magnitude(
              centroid_q[j] - longint'(cfg.track_ref[j].q)
          ) > longint'({1'b0, cfg.track_limit_q})) begin
        result.alarm.drift_q = 1'b1;
      end
    end
    return result;
  endfunction

endpackage
