# Rows stop 10 um short of every macro, and pieces narrower than 20 um are dropped.
cut_rows -halo_width_x 10 -halo_width_y 10 -row_min_width 20
