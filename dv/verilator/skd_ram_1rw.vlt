`verilator_config

// The tests walk the generate blocks of the macro tiling, so every signal
// of these small models stays public.
public_flat_rw -module "*" -var "*"
