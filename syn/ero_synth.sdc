# Synthesis times every path of the layout's constraints, those from i_rst_n included.
source [file join [file dirname [info script]] ero_top.sdc]
