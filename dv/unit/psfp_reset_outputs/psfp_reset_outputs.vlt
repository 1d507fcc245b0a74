`verilator_config
// Every stream policing module stays a module of its own. Inlined, a
// registered output port becomes a temporary that starts at zero instead of
// at random, and ties to 0 are folded into the block, which removes the
// registers that they never load. Either way an unreset output would agree
// between the copies.
no_inline -module "bf_psfp*"
