[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/pkg/ocn_pkg.sv rtl/sgl/ocn_sgl_pkg.sv rtl/lib/ocn_ram_1r1w.sv rtl/sgl/ocn_sgl_walk.sv --top ocn_sgl_walk
prep -top ocn_sgl_walk

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/pkg/ocn_pkg.sv rtl/sgl/ocn_sgl_pkg.sv rtl/lib/ocn_ram_1r1w.sv mutated.sv --top ocn_sgl_walk
prep -top ocn_sgl_walk

[strategy sat]
use sat
depth 5
