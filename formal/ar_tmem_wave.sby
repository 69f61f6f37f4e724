[tasks]
prove

[options]
mode prove
# Unbounded proof, by k-induction of 4 steps
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS --top ar_tmem_wave_fv ar_pkg.sv ar_tmem_pkg.sv ar_wave_if.sv ar_tmem_wave.sv ar_tmem_wave_view_fv.sv ar_tmem_wave_fv.sv
prep -top ar_tmem_wave_fv
memory_map
opt -fast

[files]
rtl/pkg/ar_pkg.sv
rtl/mem/ar_tmem_pkg.sv
rtl/if/ar_wave_if.sv
rtl/mem/ar_tmem_wave.sv
formal/ar_tmem_wave_view_fv.sv
formal/ar_tmem_wave_fv.sv
