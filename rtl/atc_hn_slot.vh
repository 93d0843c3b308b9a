// Slot index of an 80-entry table, included inside the units that read one

// In range by construction: with bit 6 set only the low four bits count
// (BIB slots 64 to 79), else the low six (tracker slots), so no read of a
// table passes slot 79 in simulation or in a netlist.
function [HN_SID_W-1:0] slot_index;
  input [HN_SID_W-1:0] slot;
  begin
    slot_index = slot[HN_SID_W-1] ?
        (HN_BIB_BASE | {{(HN_SID_W - HN_BIB_W) {1'b0}}, slot[HN_BIB_W-1:0]}) :
        {1'b0, slot[HN_TRK_W-1:0]};
  end
endfunction
