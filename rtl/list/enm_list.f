enm_list_sort.sv
enm_list_pathbuf.sv
enm_list.sv
