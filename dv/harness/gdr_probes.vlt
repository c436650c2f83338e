`verilator_config
// nets of gdr_core that the flush test watches; read only, the design keeps its optimizations
public_flat_rd -module "gdr_core" -var "start_valid"
public_flat_rd -module "gdr_core" -var "start_ready"
public_flat_rd -module "gdr_core" -var "start_job"
public_flat_rd -module "gdr_core" -var "done_valid"
public_flat_rd -module "gdr_core" -var "done"
public_flat_rd -module "gdr_core" -var "harq_req"
public_flat_rd -module "gdr_core" -var "harq_rsp_valid"
public_flat_rd -module "gdr_core" -var "harq_rsp"
public_flat_rd -module "gdr_core" -var "pf_hdr_valid"
public_flat_rd -module "gdr_core" -var "pf_hdr_ready"
public_flat_rd -module "gdr_core" -var "pf_hdr"
public_flat_rd -module "gdr_core" -var "pf_data_valid"
public_flat_rd -module "gdr_core" -var "pf_data_ready"
public_flat_rd -module "gdr_core" -var "flush_active"
public_flat_rd -module "gdr_core" -var "desc_valid"
public_flat_rd -module "gdr_core" -var "desc_ready"
public_flat_rd -module "gdr_core" -var "desc_jid"
// the prefetch ahead of dispatch, where the core has it; a name the core lacks is ignored
public_flat_rd -module "gdr_core" -var "harq_prefetch_pending"
public_flat_rd -module "gdr_core" -var "harq_prefetch_pages"
public_flat_rd -module "gdr_core" -var "harq_prefetch_hit"
// handshakes that the core trace prints
public_flat_rd -module "gdr_core" -var "job_valid"
public_flat_rd -module "gdr_core" -var "job_ready"
public_flat_rd -module "gdr_core" -var "harq_req_valid"
public_flat_rd -module "gdr_core" -var "harq_req_ready"
public_flat_rd -module "gdr_core" -var "dispatch_valid"
public_flat_rd -module "gdr_core" -var "dispatch_ready"
public_flat_rd -module "gdr_core" -var "register_valid"
public_flat_rd -module "gdr_core" -var "register_ready"
public_flat_rd -module "gdr_core" -var "pool_rd_req_valid"
public_flat_rd -module "gdr_core" -var "pool_rd_req_ready"
public_flat_rd -module "gdr_core" -var "pool_rd_req_jid"
public_flat_rd -module "gdr_core" -var "pool_rd_valid"
public_flat_rd -module "gdr_core" -var "pool_rd_ready"
public_flat_rd -module "gdr_core" -var "pool_rd_last"
public_flat_rd -module "gdr_core" -var "load_valid"
public_flat_rd -module "gdr_core" -var "loaded_valid"
public_flat_rd -module "gdr_core" -var "loaded_job"
public_flat_rd -module "gdr_core" -var "wb_valid"
public_flat_rd -module "gdr_core" -var "wb_ready"
public_flat_rd -module "gdr_core" -var "wb"
public_flat_rd -module "gdr_core" -var "harq_done_valid"
public_flat_rd -module "gdr_core" -var "harq_done_ready"
public_flat_rd -module "gdr_core" -var "hm_rd_req_valid_o"
public_flat_rd -module "gdr_core" -var "hm_rd_req_ready_i"
public_flat_rd -module "gdr_core" -var "hm_wr_valid_o"
public_flat_rd -module "gdr_core" -var "hm_wr_ready_i"
