// Window storage geometry, bundles and tile arrangement helpers

package cyb_window_pkg;

  import cyb_pkg::*;

  localparam int unsigned NUM_BANKS = NUM_GROUPS;
  localparam int unsigned NUM_ADDRS = NUM_GROUPS;
  localparam int unsigned SOFT_BUFS = 2;

  // A block's plane lives from R4's copy, which lands a tick after R4 reads
  // the row group, to the egress read of the same row group.
  localparam int unsigned HARD_BUFS = (LAT_TICKS - O_STAGE[3] - 1) / SLOT_TICKS + 1;
  localparam int unsigned HARD_BUF_W = $clog2(HARD_BUFS);

  // A soft row write of tile (a, b) lands a - b + ROW_DELTA_BIAS ticks after
  // the column pass forwards that tile.
  localparam int signed ROW_DELTA_BIAS = int'(L_SOFT) - int'(SLOT_TICKS);

  // A stage-3 column write of tile (a, b) lands in or after R4's read of row
  // group a when a <= b + UPDATE_SPAN.
  localparam int signed UPDATE_SPAN = int'(O_STAGE[2]) + int'(SLOT_TICKS) + int'(L_SOFT)
      - int'(O_STAGE[3]);

  // Slice 4 writes a forwarded tile one tick after C3 reads it. The place of
  // tile (a, b) holds the block two slots earlier until R4 reads its row
  // group a, so a tile with a - b > HOLD_SPAN waits a - b - HOLD_SPAN ticks
  // in a hold register first.
  localparam int signed HOLD_SPAN = int'(O_STAGE[2]) + 3 * int'(SLOT_TICKS) + 1 - int'(O_STAGE[3]);
  localparam int unsigned HOLD_TICKS = (int'(NUM_GROUPS) - 1 > HOLD_SPAN) ?
      int'(NUM_GROUPS) - 1 - HOLD_SPAN : 0;

  typedef logic [GROUP_W-1:0] addr_t;
  typedef llr_t [TILE-1:0][TILE-1:0] tile_llr_t;
  typedef ext_t [TILE-1:0][TILE-1:0] tile_ext_t;
  typedef logic [TILE-1:0][TILE-1:0] tile_bit_t;

  localparam logic [$bits(tile_llr_t)-1:0] SOFT_TILE_ONES = '1;
  localparam logic [$bits(tile_llr_t)-1:0] SOFT_TILE_ZERO = '0;

  typedef llr_t [GROUP_ROWS-1:0][CW_HALF-1:0] half_llr_t;
  typedef ext_t [GROUP_ROWS-1:0][CW_HALF-1:0] half_ext_t;
  typedef logic [GROUP_ROWS-1:0][CW_HALF-1:0] half_bit_t;

  // column group forwarded from one soft slice to the next, in bank order
  typedef struct packed {
    logic                      valid;
    tag_t                      tag;
    group_t                    group;
    logic [NUM_BANKS-1:0]      resident;
    tile_llr_t [NUM_BANKS-1:0] llr;
    tile_ext_t [NUM_BANKS-1:0] ext_row;
    tile_ext_t [NUM_BANKS-1:0] ext_col;
  } fwd_t;

  // R4's copy of a row group into the hard plane, in bank order
  typedef struct packed {
    logic                      valid;
    tag_t                      tag;
    group_t                    group;
    tile_bit_t [NUM_BANKS-1:0] d;
    tile_bit_t [NUM_BANKS-1:0] ch;
  } plane_copy_t;

  // stage-3 update of a column group of the hard plane, in bank order
  typedef struct packed {
    logic                      valid;
    tag_t                      tag;
    group_t                    group;
    tile_bit_t [NUM_BANKS-1:0] mask;
    tile_bit_t [NUM_BANKS-1:0] d;
  } plane_update_t;

  // (x + y) mod 18 and (x - y) mod 18 for x, y in 0 .. 17
  // tile waiting in a slice-4 hold register
  typedef struct packed {
    logic      resident;
    tile_llr_t llr;
    tile_ext_t ext_row;
    tile_ext_t ext_col;
  } held_tile_t;

  function automatic group_t mod_add(input int unsigned x, input int unsigned y);
    int unsigned sum;
    sum = x + y;
    if (sum >= NUM_GROUPS) sum -= NUM_GROUPS;
    return group_t'(sum);
  endfunction

  function automatic group_t mod_sub(input int unsigned x, input int unsigned y);
    return (x >= y) ? group_t'(x - y) : group_t'(x + NUM_GROUPS - y);
  endfunction

  // address of a group access in bank j
  function automatic addr_t bank_addr(input group_t group, input logic column,
                                      input int unsigned bank);
    return column ? mod_sub(bank, int'(group)) : group;
  endfunction

  function automatic tag_t tag_prev(input tag_t tag);
    return tag - tag_t'(1);
  endfunction

  function automatic logic held_tile(input int unsigned row, input int unsigned column);
    return int'(row) - int'(column) > HOLD_SPAN;
  endfunction

  function automatic int row_delta(input group_t group, input int unsigned bank);
    return int'(group) - int'(mod_sub(bank, int'(group))) + ROW_DELTA_BIAS;
  endfunction

  // Tile arrangement. Tile (a, b) sits in bank (a + b) mod 18. A row group a
  // lists its tiles by b, and row u of the group is position 216 + 12b + c
  // of codeword u. A column group b lists its tiles by a, and codeword u
  // takes column u of tile a at positions 12a + r. Moving between a group's
  // own order and bank order is a rotation by the group index, and the rest
  // is wiring.

  typedef tile_llr_t [NUM_BANKS-1:0] tiles_llr_t;
  typedef tile_bit_t [NUM_BANKS-1:0] tiles_bit_t;

  // tile i of the group goes to bank (i + group) mod 18
  function automatic tiles_llr_t to_banks_llr(input tiles_llr_t tiles, input group_t group);
    tiles_llr_t banks;
    for (int unsigned j = 0; j < NUM_BANKS; j++) banks[j] = tiles[mod_sub(j, int'(group))];
    return banks;
  endfunction

  function automatic tiles_llr_t from_banks_llr(input tiles_llr_t banks, input group_t group);
    tiles_llr_t tiles;
    for (int unsigned i = 0; i < NUM_BANKS; i++) tiles[i] = banks[mod_add(i, int'(group))];
    return tiles;
  endfunction

  function automatic tiles_bit_t to_banks_bit(input tiles_bit_t tiles, input group_t group);
    tiles_bit_t banks;
    for (int unsigned j = 0; j < NUM_BANKS; j++) banks[j] = tiles[mod_sub(j, int'(group))];
    return banks;
  endfunction

  function automatic tiles_bit_t from_banks_bit(input tiles_bit_t banks, input group_t group);
    tiles_bit_t tiles;
    for (int unsigned i = 0; i < NUM_BANKS; i++) tiles[i] = banks[mod_add(i, int'(group))];
    return tiles;
  endfunction

  function automatic half_llr_t row_of_tiles_llr(input tiles_llr_t tiles);
    half_llr_t row;
    for (int unsigned b = 0; b < NUM_GROUPS; b++) begin
      for (int unsigned u = 0; u < TILE; u++) row[u][TILE*b+:TILE] = tiles[b][u];
    end
    return row;
  endfunction

  function automatic tiles_llr_t tiles_of_row_llr(input half_llr_t row);
    tiles_llr_t tiles;
    for (int unsigned b = 0; b < NUM_GROUPS; b++) begin
      for (int unsigned u = 0; u < TILE; u++) tiles[b][u] = row[u][TILE*b+:TILE];
    end
    return tiles;
  endfunction

  function automatic half_llr_t col_of_tiles_llr(input tiles_llr_t tiles);
    half_llr_t col;
    for (int unsigned a = 0; a < NUM_GROUPS; a++) begin
      for (int unsigned r = 0; r < TILE; r++) begin
        for (int unsigned u = 0; u < TILE; u++) col[u][TILE*a+r] = tiles[a][r][u];
      end
    end
    return col;
  endfunction

  function automatic tiles_llr_t tiles_of_col_llr(input half_llr_t col);
    tiles_llr_t tiles;
    for (int unsigned a = 0; a < NUM_GROUPS; a++) begin
      for (int unsigned r = 0; r < TILE; r++) begin
        for (int unsigned u = 0; u < TILE; u++) tiles[a][r][u] = col[u][TILE*a+r];
      end
    end
    return tiles;
  endfunction

  function automatic half_bit_t row_of_tiles_bit(input tiles_bit_t tiles);
    half_bit_t row;
    for (int unsigned b = 0; b < NUM_GROUPS; b++) begin
      for (int unsigned u = 0; u < TILE; u++) row[u][TILE*b+:TILE] = tiles[b][u];
    end
    return row;
  endfunction

  function automatic tiles_bit_t tiles_of_row_bit(input half_bit_t row);
    tiles_bit_t tiles;
    for (int unsigned b = 0; b < NUM_GROUPS; b++) begin
      for (int unsigned u = 0; u < TILE; u++) tiles[b][u] = row[u][TILE*b+:TILE];
    end
    return tiles;
  endfunction

  function automatic half_bit_t col_of_tiles_bit(input tiles_bit_t tiles);
    half_bit_t col;
    for (int unsigned a = 0; a < NUM_GROUPS; a++) begin
      for (int unsigned r = 0; r < TILE; r++) begin
        for (int unsigned u = 0; u < TILE; u++) col[u][TILE*a+r] = tiles[a][r][u];
      end
    end
    return col;
  endfunction

  function automatic tiles_bit_t tiles_of_col_bit(input half_bit_t col);
    tiles_bit_t tiles;
    for (int unsigned a = 0; a < NUM_GROUPS; a++) begin
      for (int unsigned r = 0; r < TILE; r++) begin
        for (int unsigned u = 0; u < TILE; u++) tiles[a][r][u] = col[u][TILE*a+r];
      end
    end
    return tiles;
  endfunction

  // halves of a stage port: [u][p], p < 216 the column part
  function automatic half_llr_t col_half_llr(input llr_t [GROUP_ROWS-1:0][CW_LEN-1:0] full);
    half_llr_t out;
    for (int unsigned u = 0; u < GROUP_ROWS; u++) out[u] = full[u][CW_HALF-1:0];
    return out;
  endfunction

  function automatic half_llr_t row_half_llr(input llr_t [GROUP_ROWS-1:0][CW_LEN-1:0] full);
    half_llr_t out;
    for (int unsigned u = 0; u < GROUP_ROWS; u++) out[u] = full[u][CW_LEN-1:CW_HALF];
    return out;
  endfunction

  function automatic half_bit_t col_half_bit(input logic [GROUP_ROWS-1:0][CW_LEN-1:0] full);
    half_bit_t out;
    for (int unsigned u = 0; u < GROUP_ROWS; u++) out[u] = full[u][CW_HALF-1:0];
    return out;
  endfunction

  function automatic half_bit_t row_half_bit(input logic [GROUP_ROWS-1:0][CW_LEN-1:0] full);
    half_bit_t out;
    for (int unsigned u = 0; u < GROUP_ROWS; u++) out[u] = full[u][CW_LEN-1:CW_HALF];
    return out;
  endfunction

  // decision of the hard plane for a whole tile
  function automatic tile_bit_t tile_decision(input tile_llr_t llr, input tile_ext_t ext_row,
                                              input tile_ext_t ext_col);
    tile_bit_t d;
    for (int unsigned r = 0; r < TILE; r++) begin
      for (int unsigned c = 0; c < TILE; c++) begin
        d[r][c] = plane_decision(llr[r][c], ext_row[r][c], ext_col[r][c]);
      end
    end
    return d;
  endfunction

  function automatic tile_bit_t tile_sign(input tile_llr_t llr);
    tile_bit_t s;
    for (int unsigned r = 0; r < TILE; r++) begin
      for (int unsigned c = 0; c < TILE; c++) s[r][c] = llr[r][c][LLR_W-1];
    end
    return s;
  endfunction

endpackage
