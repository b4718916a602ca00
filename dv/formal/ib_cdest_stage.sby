[tasks]
n64
n448

[options]
mode prove
n64: depth 2
n448: depth 2

[engines]
smtbmc bitwuzla

[script]
# Butterfly words depend on no valid or reset and take no feedback
n64: read_slang --unroll-limit 1000000 -DSYNTHESIS -DIB_N=64 --top ib_cdest_bfly ib_pkg.sv ib_cdest_pkg.sv ib_cdest_table_pkg.sv ib_cdest_bfly.sv
n448: read_slang --unroll-limit 1000000 -DSYNTHESIS -DIB_N=448 --top ib_cdest_bfly ib_pkg.sv ib_cdest_pkg.sv ib_cdest_table_pkg.sv ib_cdest_bfly.sv
proc
opt_clean
select -assert-none w:o_words %ci* w:i_valid w:i_rst_n %u %i
select -assert-any w:o_words %ci* w:i_words %i
scc -all_cell_types -expect 0 w:o_words %ci*
design -reset

n64: read_slang --unroll-limit 1000000 -DSYNTHESIS -DIB_N=64 --top ib_cdest_stage_formal ib_pkg.sv ib_regs_pkg.sv ib_cdest_pkg.sv ib_cdest_table_pkg.sv ib_cdest_store.sv ib_cdest_phasor.sv ib_cdest_bfly.sv ib_cdest_scan_lane.sv ib_cdest_scan.sv ib_cdest.sv ib_cdest_stage_formal.sv
n448: read_slang --unroll-limit 1000000 -DSYNTHESIS -DIB_N=448 -DFOLLOW_BITS --top ib_cdest_stage_formal ib_pkg.sv ib_regs_pkg.sv ib_cdest_pkg.sv ib_cdest_table_pkg.sv ib_cdest_store.sv ib_cdest_phasor.sv ib_cdest_bfly.sv ib_cdest_scan_lane.sv ib_cdest_scan.sv ib_cdest.sv ib_cdest_stage_formal.sv

# Stage read comparison of the second copy, < and <= swapped
select -set compare w:u_alt.reading %ci6 t:$lt t:$le %u %i
select -assert-count 1 @compare
chtype -map $lt $__swap @compare
chtype -map $le $lt @compare
chtype -map $__swap $le @compare

# Scan outputs free and shared
cutpoint w:u_ref.scan_busy w:u_ref.scan_done w:u_ref.scan_clamp w:u_ref.scan_load w:u_ref.scan_disp w:u_ref.scan_tone
cutpoint -undef w:u_alt.scan_busy w:u_alt.scan_done w:u_alt.scan_clamp w:u_alt.scan_load w:u_alt.scan_disp w:u_alt.scan_tone
connect -set u_alt.scan_busy u_ref.scan_busy
connect -set u_alt.scan_done u_ref.scan_done
connect -set u_alt.scan_clamp u_ref.scan_clamp
connect -set u_alt.scan_load u_ref.scan_load
connect -set u_alt.scan_disp u_ref.scan_disp
connect -set u_alt.scan_tone u_ref.scan_tone

# Phasor rows free and shared
cutpoint w:u_ref.fill_rows
cutpoint -undef w:u_alt.fill_rows
connect -set u_alt.fill_rows u_ref.fill_rows

# Butterfly words, see the wrapper
cutpoint w:u_ref.bfly_out
cutpoint -undef w:u_alt.bfly_out
connect -set u_alt.bfly_out alt_bfly_words

prep -top ib_cdest_stage_formal

[files]
../../rtl/common/ib_pkg.sv
../../rtl/common/ib_regs_pkg.sv
../../rtl/cdest/ib_cdest_pkg.sv
../../rtl/cdest/ib_cdest_table_pkg.sv
../../rtl/cdest/ib_cdest_store.sv
../../rtl/cdest/ib_cdest_phasor.sv
../../rtl/cdest/ib_cdest_bfly.sv
../../rtl/cdest/ib_cdest_scan_lane.sv
../../rtl/cdest/ib_cdest_scan.sv
../../rtl/cdest/ib_cdest.sv
ib_cdest_stage_formal.sv
