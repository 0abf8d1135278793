`verilator_config
// Standard cells are inlined through --flatten and marked no_inline here. Verilator then
// skips its per-instance size check, which walks every instance of the cell type and so
// grows with the square of the cell count.
no_inline -module "*_ASAP7_75t_R"
