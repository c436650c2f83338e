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
