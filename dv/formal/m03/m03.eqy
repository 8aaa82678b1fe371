# Deliberate test bug M03 changes "value > max" to ">=" in the shared saturation.
# At equality both branches return max, so the function is unchanged; this
# proves it at the widths of the equalizer gradient.
[gold]
read_slang -DFD_LANES=16 ../../../rtl/fd_pkg.sv ../../../rtl/fd_equalizer_pkg.sv gold.sv --top cone
prep -top cone

[gate]
read_slang -DFD_LANES=16 ../../../rtl/fd_pkg.sv ../../../rtl/fd_equalizer_pkg.sv gate.sv --top cone
prep -top cone

[strategy sat]
use sat
depth 1
