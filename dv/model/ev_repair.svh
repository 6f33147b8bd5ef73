// Stripe-level REPAIR and VERIFY suspect location

localparam int EV_KES_MAX_T = 256;

typedef enum int {
  EV_REPAIR_OK,
  EV_REPAIR_INVALID,
  EV_REPAIR_SOLVE_FAILED,
  EV_REPAIR_TOO_MANY_BAD,
  EV_REPAIR_SOLVE_LIMIT
} ev_repair_status_e;

class ev_repair_result;
  ev_repair_status_e status;
  ev_solve_status_e solve_status;
  bit bad[];
  int located[$];
  // Tile in which each position joined the bad set (0 for an erasure), -1 if never
  int joined_tile[];
  int solves;
  int solve_limit;
  int most_tile_solves;
  int tiles_written;
  int failed_tile;
  longint unsigned solve_butterflies;
endclass

class ev_verify_result;
  bit suspect[];
  int suspects[$];
  int failing_columns;
  int explained_columns;
  int unlocated_columns;
  int refused_columns;
  int solves;
  longint unsigned solve_butterflies;
endclass

class ev_repair;
  ev_code code;
  ev_kes kes;
  int tile_width;

  function new(ev_code code_handle, int tile_width_value = 32);
    code = code_handle;
    kes = new(code.fft);
    tile_width = tile_width_value;
  endfunction

  // Number of shards in a set
  static function int count_of(bit set[]);
    int total = 0;
    foreach (set[i]) total += set[i];
    return total;
  endfunction

  // Every successful solve within 2e + f <= T adds at least one shard, so floor((T - f) / 2)
  // solves always suffice and a smaller descriptor limit is raised to it.
  function int effective_limit(int descriptor_limit, int erasures);
    int needed = (code.t - erasures) / 2;
    return (descriptor_limit < needed) ? needed : descriptor_limit;
  endfunction

  // Solve one column against the current bad set and merge what it locates
  protected function ev_solve_status_e solve_column(ev_vec_t column, ref bit bad[],
                                                    input ev_repair_result result, input int tile);
    ev_solve_result solved;
    int fresh = 0;

    solved = kes.locate(code.omega(column), code.erased_count, code.beta_star, code.n, code.big_n);
    result.solves++;
    result.solve_butterflies += solved.butterflies;
    if (solved.status != EV_SOLVE_OK) return solved.status;

    foreach (solved.positions[i]) begin
      if (!bad[solved.positions[i]]) begin
        bad[solved.positions[i]] = 1;
        result.located.push_back(solved.positions[i]);
        result.joined_tile[solved.positions[i]] = tile;
        fresh++;
      end
    end
    return (fresh == 0) ? EV_SOLVE_NOTHING_NEW : EV_SOLVE_OK;
  endfunction

  // REPAIR of a whole stripe, tile by tile in stripe order. A tile is written (its rows in
  // the bad set) only when every one of its columns passes the Omega check, and the first
  // failed solve stops the stripe with the failing tile unwritten.
  function ev_repair_result repair(ref ev_stripe_t shards, input bit erased_in[],
                                   input int descriptor_limit);
    ev_repair_result result = new();
    int symbols = shards[0].size();
    int erasures;
    bit bad[];

    result.status = EV_REPAIR_OK;
    result.solve_status = EV_SOLVE_OK;
    result.solves = 0;
    result.most_tile_solves = 0;
    result.tiles_written = 0;
    result.failed_tile = -1;
    result.solve_butterflies = 0;
    bad = erased_in;
    result.bad = bad;
    result.joined_tile = new[bad.size()];
    foreach (bad[i]) result.joined_tile[i] = bad[i] ? 0 : -1;

    // Descriptor checks
    erasures = count_of(bad);
    if (code.t > EV_KES_MAX_T || erasures > code.t) begin
      result.status = EV_REPAIR_INVALID;
      return result;
    end
    result.solve_limit = effective_limit(descriptor_limit, erasures);
    code.set_erasures(bad);

    for (int first = 0; first < symbols; first += tile_width) begin
      int last = (first + tile_width < symbols) ? first + tile_width : symbols;
      int tile = first / tile_width;
      int tile_solves = 0;
      ev_vec_t decoded[];

      forever begin
        int failing = -1;

        // Erasure-decode and check every column of the tile
        decoded = new[last - first];
        for (int p = first; p < last; p++) begin
          ev_vec_t column = code.column_of(shards, p);
          if (!code.recover_column(column) && failing < 0) failing = p;
          decoded[p-first] = column;
        end
        if (failing < 0) break;

        // Solve the first failing column
        if (result.solves >= result.solve_limit) begin
          result.status = EV_REPAIR_SOLVE_LIMIT;
          result.failed_tile = tile;
          result.bad = bad;
          return result;
        end
        result.solve_status = solve_column(code.column_of(shards, failing), bad, result, tile);
        tile_solves++;
        if (tile_solves > result.most_tile_solves) result.most_tile_solves = tile_solves;
        result.bad = bad;
        if (result.solve_status != EV_SOLVE_OK) begin
          result.status = EV_REPAIR_SOLVE_FAILED;
          result.failed_tile = tile;
          return result;
        end
        if (count_of(bad) > code.t) begin
          result.status = EV_REPAIR_TOO_MANY_BAD;
          result.failed_tile = tile;
          return result;
        end
        code.set_erasures(bad);
      end

      // Write the rows in the bad set
      for (int p = first; p < last; p++) begin
        foreach (bad[i]) if (bad[i]) shards[i][p] = decoded[p-first][i];
      end
      result.tiles_written++;
    end
    return result;
  endfunction

  // Top min(T, 256) syndrome coefficients. For T above 256 they are the syndrome of the
  // nested code with n - k = 256, which contains ours, so the solver never sees more.
  function ev_vec_t location_syndrome(ev_vec_t syndrome);
    int size = (code.t < EV_KES_MAX_T) ? code.t : EV_KES_MAX_T;
    ev_vec_t top = new[size];
    foreach (top[i]) top[i] = syndrome[code.t-size+i];
    return top;
  endfunction

  // VERIFY location. Every failing column is first tested against the suspects found so
  // far, read as erasures, and solved only when they do not explain it. Solving only the
  // first failing column of a tile would miss a second bad shard that fails another column.
  function ev_verify_result verify(const ref ev_stripe_t shards);
    ev_verify_result result = new();
    int symbols = shards[0].size();
    bit suspect[];
    bit stale = 0;

    suspect = new[code.n];
    result.failing_columns = 0;
    result.explained_columns = 0;
    result.unlocated_columns = 0;
    result.refused_columns = 0;
    result.solves = 0;
    result.solve_butterflies = 0;
    code.set_erasures(suspect);

    for (int p = 0; p < symbols; p++) begin
      ev_vec_t column = code.column_of(shards, p);
      ev_vec_t syndrome = code.syndrome(column);
      ev_solve_result solved;
      int fresh = 0;

      if (ev_kes::degree(syndrome) < 0) continue;
      result.failing_columns++;

      // Explained by the suspects as erasures, always so once there are T of them
      if (count_of(suspect) >= code.t) begin
        result.explained_columns++;
        continue;
      end
      if (count_of(suspect) > 0) begin
        if (stale) code.set_erasures(suspect);
        stale = 0;
        if (code.omega_check(code.omega(column))) begin
          result.explained_columns++;
          continue;
        end
      end

      // Locate from the nested-code syndrome
      solved = kes.locate(location_syndrome(syndrome), 0, code.beta_star, code.n, code.big_n);
      result.solves++;
      result.solve_butterflies += solved.butterflies;
      if (solved.status == EV_SOLVE_OK) begin
        foreach (solved.positions[i]) fresh += !suspect[solved.positions[i]];
      end

      // More than T suspects could not be read as erasures, so roots that would
      // take them past T are dropped and the column stays unlocated
      if (count_of(suspect) + fresh > code.t) begin
        result.refused_columns++;
        fresh = 0;
      end
      if (fresh == 0) begin
        result.unlocated_columns++;
      end else begin
        foreach (solved.positions[i]) suspect[solved.positions[i]] = 1;
        stale = 1;
      end
    end

    result.suspect = suspect;
    foreach (suspect[i]) if (suspect[i]) result.suspects.push_back(i);
    return result;
  endfunction
endclass
