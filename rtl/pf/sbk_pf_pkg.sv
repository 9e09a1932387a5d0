package sbk_pf_pkg;
  import sbk_pkg::*;

  // signed positions in a page: an index plus or minus a stride
  localparam int unsigned PF_POS_W = PF_INDEX_W + 2;

  // stride times the largest D + G - 1, 19 x 63
  localparam int unsigned PF_LIMIT_W = 12;

  // lines owed by one trigger, up to the largest degree
  localparam int unsigned PF_DEGREE_W = 3;

  // stream table entry
  typedef struct packed {
    logic                   valid;
    logic [PF_PAGE_W-1:0]   page;
    logic [PART_W-1:0]      part;
    logic [PF_INDEX_W-1:0]  last;
    logic [PF_STRIDE_W-1:0] stride;
    logic [PF_CONF_W-1:0]   conf;
    logic [PF_INDEX_W-1:0]  furthest;
  } sbk_pf_entry_t;

  // a line waiting in a port's candidate buffer
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [PART_W-1:0]      part;
  } sbk_pf_cand_t;

  // degree G of a level
  function automatic logic [PF_DEGREE_W-1:0] pf_degree(input logic [PF_LEVEL_W-1:0] level);
    case (level)
      3'd1, 3'd2: return PF_DEGREE_W'(1);
      3'd3: return PF_DEGREE_W'(2);
      3'd4: return PF_DEGREE_W'(4);
      default: return '0;
    endcase
  endfunction

  // stride x (D + G - 1), which is 2, 4, 9 and 19 at levels 1 to 4
  function automatic logic signed [PF_LIMIT_W-1:0] pf_reach(
      input logic signed [PF_STRIDE_W-1:0] stride, input logic [PF_LEVEL_W-1:0] level);
    logic signed [PF_LIMIT_W-1:0] wide;
    wide = PF_LIMIT_W'(stride);
    case (level)
      3'd1: return wide <<< 1;
      3'd2: return wide <<< 2;
      3'd3: return (wide <<< 3) + wide;
      3'd4: return (wide <<< 4) + (wide <<< 1) + wide;
      default: return '0;
    endcase
  endfunction

  // stride x (D + G - 2), how far the limit lies beyond the first line sent from the index
  function automatic logic signed [PF_LIMIT_W-1:0] pf_reach_past_first(
      input logic signed [PF_STRIDE_W-1:0] stride, input logic [PF_LEVEL_W-1:0] level);
    logic signed [PF_LIMIT_W-1:0] wide;
    wide = PF_LIMIT_W'(stride);
    case (level)
      3'd1: return wide;
      3'd2: return (wide <<< 1) + wide;
      3'd3: return wide <<< 3;
      3'd4: return (wide <<< 4) + (wide <<< 1);
      default: return '0;
    endcase
  endfunction

endpackage
