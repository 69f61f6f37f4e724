// Slot issued at the head of a lane pipeline
interface ar_slot_if;
  import ar_pkg::*;
  lane_slot_t slot;

  modport issue(output slot);
  modport use_slot(input slot);
endinterface
