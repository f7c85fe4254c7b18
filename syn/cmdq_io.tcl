# APB ports of nvp_cmdq together on the top edge (IO_CONSTRAINTS)
set_io_pin_constraint -group -region top:* -pin_names {
  psel_i penable_i pwrite_i paddr_i* pstrb_i* pwdata_i* prdata_o* pready_o pslverr_o
}
