# Constraints for synthesis, before placement

source [file join [file dirname [info script]] constraints.sdc]

# The reset fans out unbuffered until placement, so a unit's synthesis leaves
# it untimed. Layout times it with the full constraints, and so does the whole
# block's synthesis, which builds its buffer trees.
set_false_path -from [get_ports i_rst_n]
