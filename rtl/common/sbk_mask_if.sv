// shadow and active way masks between the register block, the allocation engine and the mask table
interface sbk_mask_if;
  import sbk_pkg::*;

  // software shadow write and commit
  logic                               shadow_write;
  logic [   PART_W-1:0]               shadow_part;
  logic [ MAX_WAYS-1:0]               shadow_data;
  logic                               commit;

  // allocation engine commit
  logic                               alloc_commit;
  logic [MAX_PARTS-1:0]               alloc_part_sel;
  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] alloc_mask;

  // current masks
  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] shadow;
  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] active;

  modport regs(output shadow_write, shadow_part, shadow_data, commit, input shadow, active);
  modport alloc(output alloc_commit, alloc_part_sel, alloc_mask, input active);
  modport mask_table(
      input shadow_write, shadow_part, shadow_data, commit,
      input alloc_commit, alloc_part_sel, alloc_mask,
      output shadow, active
  );

endinterface
