[tasks]
banks
plane
hard
hard_reads
slice1
slice2
slice3
slice4

[options]
mode prove
banks: depth 2
plane: depth 2
hard: depth 2
hard_reads: depth 2
slice1: depth 3
slice2: depth 3
slice3: depth 3
slice4: depth 3

[engines]
smtbmc bitwuzla

[script]
banks: read_slang -D FORMAL -D CYB_CHECK_BANKS -F window.f --top cyb_window_banks_check
plane: read_slang -D FORMAL -D CYB_CHECK_PLANE -F window.f --top cyb_window_banks_check
banks: prep -top cyb_window_banks_check
plane: prep -top cyb_window_banks_check
hard: read_slang -D FORMAL --blackboxed-module cyb_window_store --blackboxed-module cyb_window_owner -F hard.f --top cyb_formal_plane
hard: prep -top cyb_formal_plane
hard_reads: read_slang -D FORMAL -D CYB_CHECK_READS --blackboxed-module cyb_window_store --blackboxed-module cyb_window_owner -F hard.f --top cyb_formal_plane
hard_reads: prep -top cyb_formal_plane
slice1: read_slang -D FORMAL --unroll-limit=100000 --blackboxed-module cyb_window_store --blackboxed-module cyb_window_owner -F slice.f --top cyb_formal_slice -G STAGE=0
slice2: read_slang -D FORMAL --unroll-limit=100000 --blackboxed-module cyb_window_store --blackboxed-module cyb_window_owner -F slice.f --top cyb_formal_slice -G STAGE=1
slice3: read_slang -D FORMAL --unroll-limit=100000 --blackboxed-module cyb_window_store --blackboxed-module cyb_window_owner -F slice.f --top cyb_formal_slice -G STAGE=2
slice4: read_slang -D FORMAL --unroll-limit=100000 --blackboxed-module cyb_window_store --blackboxed-module cyb_window_owner -F slice.f --top cyb_formal_slice -G STAGE=3
slice1: prep -top cyb_formal_slice
slice2: prep -top cyb_formal_slice
slice3: prep -top cyb_formal_slice
slice4: prep -top cyb_formal_slice
slice4: cutpoint -blackbox

[files]
cyb_pkg.sv rtl/cyb_pkg.sv
cyb_window_pkg.sv rtl/cyb_window_pkg.sv
cyb_window_banks_check.sv dv/formal/cyb_window_banks_check.sv
cyb_assert.svh rtl/cyb_assert.svh
cyb_sched.sv rtl/cyb_sched.sv
cyb_window_owner.sv rtl/cyb_window_owner.sv
cyb_window_store.sv rtl/cyb_window_store.sv
cyb_window_hard.sv rtl/cyb_window_hard.sv
cyb_tile_writes_check.sv dv/formal/cyb_tile_writes_check.sv
cyb_formal_plane.sv dv/formal/cyb_formal_plane.sv
cyb_window_copy.sv rtl/cyb_window_copy.sv
cyb_window_hold.sv rtl/cyb_window_hold.sv
cyb_window_soft.sv rtl/cyb_window_soft.sv
cyb_window_entry.sv rtl/cyb_window_entry.sv
cyb_window_last.sv rtl/cyb_window_last.sv
cyb_formal_slice.sv dv/formal/cyb_formal_slice.sv

[file window.f]
cyb_pkg.sv
cyb_window_pkg.sv
cyb_window_banks_check.sv

[file hard.f]
cyb_pkg.sv
cyb_window_pkg.sv
cyb_sched.sv
cyb_window_owner.sv
cyb_window_store.sv
cyb_window_hard.sv
cyb_tile_writes_check.sv
cyb_formal_plane.sv

[file slice.f]
cyb_pkg.sv
cyb_window_pkg.sv
cyb_sched.sv
cyb_window_owner.sv
cyb_window_store.sv
cyb_window_copy.sv
cyb_window_hold.sv
cyb_window_soft.sv
cyb_window_entry.sv
cyb_window_last.sv
cyb_tile_writes_check.sv
cyb_formal_slice.sv
