module sbk_port_pick #(
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] request,
    input  logic [INDEX_W-1:0] start,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  localparam int unsigned LEVELS = INDEX_W;
  localparam int unsigned LEAVES = 2 ** LEVELS;

  logic [WIDTH-1:0] upper;
  logic [INDEX_W-1:0] upper_index;
  logic [INDEX_W-1:0] any_index;
  logic upper_found;

  // requests at or above the start index go first
  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      upper[bit_index] = request[bit_index] && INDEX_W'(bit_index) >= start;
    end
  end

  // lowest request of a vector, as a tree of depth log2 WIDTH
  function automatic logic [INDEX_W:0] lowest(input logic [WIDTH-1:0] vector);
    logic [LEAVES-1:0]              node_found;
    logic [LEAVES-1:0][INDEX_W-1:0] node_index;
    node_found = LEAVES'(vector);
    node_index = '0;
    for (int level = 0; level < LEVELS; level++) begin
      for (int node = 0; node < (LEAVES >> (level + 1)); node++) begin
        if (node_found[2*node]) begin
          node_index[node] = node_index[2*node];
        end else begin
          node_index[node] = node_index[2*node+1] | (INDEX_W'(1) << level);
        end
        node_found[node] = node_found[2*node] || node_found[2*node+1];
      end
    end
    return {node_found[0], node_index[0]};
  endfunction

  assign {upper_found, upper_index} = lowest(upper);
  assign {found, any_index} = lowest(request);
  assign index = upper_found ? upper_index : any_index;

endmodule
