[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/pkg/ocn_pkg.sv rtl/lib/ocn_ram_1r1w.sv rtl/lib/ocn_fifo.sv rtl/lib/ocn_fifo_ram.sv rtl/lib/ocn_skid.sv rtl/sqe_fetch/ocn_sqe_fetch_pkg.sv rtl/sqe_fetch/ocn_sqe_fetch_emit.sv rtl/sqe_fetch/ocn_sqe_fetch.sv --top ocn_sqe_fetch
prep -top ocn_sqe_fetch

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/pkg/ocn_pkg.sv rtl/lib/ocn_ram_1r1w.sv rtl/lib/ocn_fifo.sv rtl/lib/ocn_fifo_ram.sv rtl/lib/ocn_skid.sv rtl/sqe_fetch/ocn_sqe_fetch_pkg.sv rtl/sqe_fetch/ocn_sqe_fetch_emit.sv mutated.sv --top ocn_sqe_fetch
prep -top ocn_sqe_fetch

[strategy sat]
use sat
depth 1
