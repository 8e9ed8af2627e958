// =============================================================================
// dma_lint.vlt
// Lint waivers for the DMA unit lint run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared package that the DMA uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"

// Bits is read only when the RAM wrapper maps to macros
lint_off -rule UNUSEDPARAM -file "*rtl/common/mtn_ram_1r1w.sv" -match "*Bits*"

// The assertion macros read rst_ni in disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*rtl/dma/mtn_dma.sv"
