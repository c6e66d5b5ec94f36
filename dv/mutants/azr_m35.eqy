# ============================================================================
# azr_m35.eqy : M35 against the unchanged candidate selection
# ============================================================================

# Run from the mutant's copy, in which gold/ links to the unchanged rtl/.

[gold]
read_slang -D SYNTHESIS gold/azr_pkg.sv gold/azr_ldpc_code_pkg.sv gold/azr_gf_pkg.sv gold/azr_outer_pkg.sv gold/azr_outer_explain.sv gold/azr_outer_select.sv --top azr_outer_select
hierarchy -top azr_outer_select
proc
flatten
# faulty register reaches found_empty only
select -assert-none w:best_empty_q %co* o:* %i o:found_empty %d
design -reset
read_slang -D SYNTHESIS gold/azr_pkg.sv gold/azr_ldpc_code_pkg.sv gold/azr_gf_pkg.sv gold/azr_outer_pkg.sv gold/azr_outer_explain.sv gold/azr_outer_select.sv dv/mutants/azr_m35_view.sv --top azr_m35_view
hierarchy -top azr_m35_view
proc
flatten
# Candidates, keys and the stand-in and settled flags left free. A flag of
# its own in each design lets induction start where the two differ.
expose -input w:u_select.k3_valid_q w:u_select.k3_checked w:u_select.k3_standin w:u_select.k3_key_q w:u_select.best_key_q w:u_select.best_standin_q w:u_select.best_settled_q w:u_select.k3_empty_q
opt_clean
# Model the asynchronous reset as acting without a clock edge, or induction
# starts from flags that a reset left stale.
clk2fflogic

[gate]
read_slang -D SYNTHESIS rtl/azr_pkg.sv rtl/azr_ldpc_code_pkg.sv rtl/azr_gf_pkg.sv rtl/azr_outer_pkg.sv rtl/azr_outer_explain.sv rtl/azr_outer_select.sv --top azr_outer_select
hierarchy -top azr_outer_select
proc
flatten
# faulty register reaches found_empty only
select -assert-none w:best_empty_q %co* o:* %i o:found_empty %d
design -reset
read_slang -D SYNTHESIS rtl/azr_pkg.sv rtl/azr_ldpc_code_pkg.sv rtl/azr_gf_pkg.sv rtl/azr_outer_pkg.sv rtl/azr_outer_explain.sv rtl/azr_outer_select.sv dv/mutants/azr_m35_view.sv --top azr_m35_view
hierarchy -top azr_m35_view
proc
flatten
# Candidates, keys and the stand-in and settled flags left free. A flag of
# its own in each design lets induction start where the two differ.
expose -input w:u_select.k3_valid_q w:u_select.k3_checked w:u_select.k3_standin w:u_select.k3_key_q w:u_select.best_key_q w:u_select.best_standin_q w:u_select.best_settled_q w:u_select.k3_empty_q
opt_clean
# Model the asynchronous reset as acting without a clock edge, or induction
# starts from flags that a reset left stale.
clk2fflogic

# Only the ports are matched, so both flags stay inside one partition and
# the proof can use that the empty flag is written whenever the found flag
# is set
[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match start
gold-match found
gold-match found_empty_read
gold-match u_select.k3_valid_q
gold-match u_select.k3_checked
gold-match u_select.k3_standin
gold-match u_select.k3_key_q
gold-match u_select.best_key_q
gold-match u_select.best_standin_q
gold-match u_select.best_settled_q
gold-match u_select.k3_empty_q

# Both outputs in one partition, so that the found flag is not cut out of
# the proof of the empty flag
[partition *]
merge found*

[strategy sby]
use sby
depth 5
engine smtbmc yices
