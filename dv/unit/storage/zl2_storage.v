// Storage of the migration tables against bank SRAM, from the shared definitions
module zl2_storage #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = (BANK_BYTES / 512 < 1024) ? BANK_BYTES / 512 : 1024
);
  `include "zl2_defs.vh"

  localparam integer FWD_BITS = REMAP_ENTRIES * FWD_ENTRY_W;
  localparam integer INV_BITS = REMAP_ENTRIES * INV_ENTRY_W;
  // Counter entries without valid and pin in the way RAMs, valid, pin and
  // pseudo-LRU bits in flops
  localparam integer HEAT_BITS = HEAT_SETS * (HEAT_WAYS * (HEAT_ENTRY_W - 2))
                               + HEAT_SETS * (HEAT_WAYS * 2 + HEAT_LRU_W);

  // One proximity table serves the chip, so a bank carries its share of it
  localparam integer PROX_CHIP_BITS = PROX_ENTRIES * PROX_ENTRY_W;
  localparam integer PER_BANK_BITS = FWD_BITS + INV_BITS + HEAT_BITS;

  // Data bits without their check bits, which is the stricter measure
  localparam integer DATA_BITS = SETS * WAYS * LINE_BITS;
  localparam integer TAG_BITS = SETS * (WAYS * TAG_ENTRY_W + WAYS - 1);
  localparam integer BANK_SRAM_BITS = DATA_BITS + TAG_BITS;

  initial begin
    $display("STORAGE banks=%0d bank_bytes=%0d remap_entries=%0d forward=%0d inverse=%0d heat=%0d proximity_chip=%0d per_bank=%0d data=%0d tags=%0d sram=%0d",
             NUM_BANKS, BANK_BYTES, REMAP_ENTRIES, FWD_BITS, INV_BITS, HEAT_BITS, PROX_CHIP_BITS,
             PER_BANK_BITS, DATA_BITS, TAG_BITS, BANK_SRAM_BITS);
  end
endmodule
