# Rows stop 1 um from each macro rather than at the macro placer's 2 um halo. The placer abuts
# macros at their halos, and the 4 um channel between two macros must keep rows for the tie cells
# of their pins and for the leaf clock buffers that CTS puts there.
cut_rows -halo_width_x 1 -halo_width_y 1
