# Transition limit on the core's outputs
# An output port has no limit of its own, so the core could leave a small driver on a long wire to
# its pin, and the array then finds the pin past the limit through the core's abstract. The ports take
# the cells' own limit (the libraries' default_max_transition, in ps), and the slew repair buffers
# those nets like any other.
set_max_transition 320 [all_outputs]
