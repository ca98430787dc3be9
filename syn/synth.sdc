# Constraints for synthesis: those of the layout, less the reset net
#
# rst_n fans out to every register of the block and is only buffered at
# placement, so before then its delay is not known. We time it from placement
# on, where constraints.sdc applies in full. Paths are from the repository root.
source syn/constraints.sdc
set_false_path -from [get_ports rst_n]
