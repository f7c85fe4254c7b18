`verilator_config

// Backdoor access to the register file and TCM arrays by scope name
public_flat_rw -module "nvp_ram_1p" -var "mem_q"
public_flat_rw -module "nvp_ram_2p" -var "mem_q"
