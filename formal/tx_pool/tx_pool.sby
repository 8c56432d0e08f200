[tasks]
free_side
whole covered_free
whole_small covered_free small
cover
cover_small covered_free small

[options]
free_side: mode prove
free_side: depth 2
whole: mode bmc
whole: depth 15
whole_small: mode prove
whole_small: depth 1
cover: mode cover
cover: depth 17
cover_small: mode cover
cover_small: depth 14
multiclock off
timeout 1800

[engines]
free_side: smtbmc bitwuzla
whole: smtbmc bitwuzla
whole_small: smtbmc bitwuzla
cover: smtbmc yices
cover_small: smtbmc yices

[script]
free_side: read_slang --blackboxed-module fakeram7_256x256 -G NUM_CELLS=8 -G RECLAIM_ASSUMED=1 --top gft_tx_pool_formal gft_pkg.sv gft_txc_pkg.sv gft_fifo.sv gft_ram_1r1w.sv gft_ram_sp.sv fakeram7_256x256.sv gft_tx_pool_cells.sv gft_tx_pool_lists.sv gft_tx_pool.sv gft_tx_pool_formal.sv
whole: read_slang --blackboxed-module fakeram7_256x256 -G NUM_CELLS=8 -G RECLAIM_ASSUMED=0 --top gft_tx_pool_formal gft_pkg.sv gft_txc_pkg.sv gft_fifo.sv gft_ram_1r1w.sv gft_ram_sp.sv fakeram7_256x256.sv gft_tx_pool_cells.sv gft_tx_pool_lists.sv gft_tx_pool.sv gft_tx_pool_formal.sv
cover: read_slang --blackboxed-module fakeram7_256x256 -G NUM_CELLS=8 -G RECLAIM_ASSUMED=0 --top gft_tx_pool_formal gft_pkg.sv gft_txc_pkg.sv gft_fifo.sv gft_ram_1r1w.sv gft_ram_sp.sv fakeram7_256x256.sv gft_tx_pool_cells.sv gft_tx_pool_lists.sv gft_tx_pool.sv gft_tx_pool_formal.sv
small: read_slang --blackboxed-module fakeram7_256x256 -G NUM_CELLS=4 -G RECLAIM_ASSUMED=0 --top gft_tx_pool_formal gft_pkg.sv gft_txc_pkg.sv gft_fifo.sv gft_ram_1r1w.sv gft_ram_sp.sv fakeram7_256x256.sv gft_tx_pool_cells.sv gft_tx_pool_lists.sv gft_tx_pool.sv gft_tx_pool_formal.sv
hierarchy -top gft_tx_pool_formal
proc
flatten
# The cell data RAM plays no part in ownership, so its macro is cut out and
# its read data left free.
delete t:fakeram7_256x256
setundef -undriven -anyseq
# The free side is proved with the session lists cut off at the reclaimer's
# outputs, which then follow the lists' guarantee.
# The whole pool runs with the reclaimer's covered decision free, so the
# sequence arithmetic drops out and the check holds whatever snd_una does.
covered_free: cutpoint w:u_pool.u_lists.covered
free_side: cutpoint w:u_pool.reclaim_push w:u_pool.reclaim_session w:u_pool.reclaim_count w:u_pool.reclaim_cell w:u_pool.list_busy w:u_pool.pool_arb_message

[files]
../../rtl/gft_pkg.sv
../../rtl/tx/gft_txc_pkg.sv
../../rtl/common/gft_fifo.sv
../../rtl/common/gft_ram_1r1w.sv
../../rtl/common/gft_ram_sp.sv
../../rtl/common/models/fakeram7_256x256.sv
../../rtl/tx/gft_tx_pool_cells.sv
../../rtl/tx/gft_tx_pool_lists.sv
../../rtl/tx/gft_tx_pool.sv
gft_tx_pool_formal.sv
