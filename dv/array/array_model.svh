// Reference model of one strip of the alignment recurrences

class array_model;

  localparam int ScoreTop = 1023;

  int unsigned rows;
  bit          nucleotide;
  int          gap_open;
  int          gap_ext;
  int          match;
  int          mismatch;
  int          n_score;
  bit          active        [];
  int          query_code    [];
  int          matrix        [];

  // Per stream: H and E of the previous column, and H above row 0 there
  int          h_left        [2 ] [];
  int          e_left        [2 ] [];
  int          top_left      [2 ];

  // Cells whose unclamped H was exactly the top or above it, and cells where
  // two of E, F and the diagonal term tie for a nonzero H
  int unsigned exact_top;
  int unsigned over_top;
  int unsigned ties;

  // Set by each column when the last row is active and beats every row above
  bit          last_row_best;

  function new(int unsigned rows, bit nucleotide);
    this.rows = rows;
    this.nucleotide = nucleotide;
    active = new[rows];
    query_code = new[rows];
    matrix = new[rows * 32];
    for (int s = 0; s < 2; s++) begin
      h_left[s]   = new[rows];
      e_left[s]   = new[rows];
      top_left[s] = 0;
    end
  endfunction

  static function int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Substitution score of query row r against database code
  function int score(int r, int code);
    if (nucleotide) begin
      if (code == 4 || query_code[r] == 4) return n_score;
      return (code == query_code[r]) ? match : mismatch;
    end
    return matrix[r*32+code];
  endfunction

  // One column of one stream. h_top and f_top are H and F above the first row.
  function void column(int stream, bit first, int code, int h_top, int f_top, output int h_last,
                       output int f_last, output int col_max);
    int h_up;
    int f_up;
    int diag;
    int e;
    int f;
    int d;
    int h;

    if (first) begin
      for (int r = 0; r < rows; r++) begin
        h_left[stream][r] = 0;
        e_left[stream][r] = 0;
      end
      top_left[stream] = 0;
    end

    h_up = h_top;
    f_up = f_top;
    diag = top_left[stream];
    col_max = 0;
    last_row_best = 1'b0;
    for (int r = 0; r < rows; r++) begin
      e = max2(0, max2(e_left[stream][r] - gap_ext, h_left[stream][r] - gap_open));
      f = max2(0, max2(f_up - gap_ext, h_up - gap_open));
      d = max2(0, diag + score(r, code));
      h = max2(e, max2(f, d));
      if (active[r] && h > 0 && int'(e == h) + int'(f == h) + int'(d == h) > 1) ties++;
      if (active[r] && h == ScoreTop) exact_top++;
      if (active[r] && h > ScoreTop) over_top++;
      if (h > ScoreTop) h = ScoreTop;
      if (active[r]) begin
        if (r == rows - 1) last_row_best = h > col_max;
        col_max = max2(col_max, h);
      end
      diag = h_left[stream][r];
      h_left[stream][r] = h;
      e_left[stream][r] = e;
      h_up = h;
      f_up = f;
    end
    top_left[stream] = h_top;
    h_last = h_up;
    f_last = f_up;
  endfunction

endclass
