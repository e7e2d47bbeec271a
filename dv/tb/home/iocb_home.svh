`include "home/iocb_home_types.svh"
`include "home/iocb_home_config.svh"
`include "home/iocb_home_model.svh"
`include "home/iocb_cpu_cache.svh"
