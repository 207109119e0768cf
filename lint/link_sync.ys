# Registers that take the partner's link-up: only the first flop of its synchronizer may
hierarchy -top aln_nma
proc
flatten
opt_clean
select -assert-count 1 w:mesh_link_up_i
select -set link_regs w:mesh_link_up_i %coe* %co1 t:$*dff* t:$*dlatch* t:$mem* %u %u %i
select -list @link_regs
select -assert-count 1 @link_regs
select -assert-count 1 @link_regs c:*.u_link_sync.meta_q %i
