#pragma once

#include "gdr_basegraph.h"
#include "gdr_bler.h"
#include "gdr_crc.h"
#include "gdr_descriptor.h"
#include "gdr_encoder.h"
#include "gdr_float_ldpc.h"
#include "gdr_harq.h"
#include "gdr_job.h"
#include "gdr_ldpc.h"
#include "gdr_queue_model.h"
#include "gdr_ratematch.h"
#include "gdr_segment.h"
#include "gdr_vectors.h"

// Link build/model/libgdr_model.a (make -f dv/model/unit.mk model-lib) with
// -pthread. The base-graph tables come from the installed py3gpp at first
// use, so python3 with py3gpp must be on PATH unless GDR_BG_CSV_DIR names
// the folder of bg1.csv and bg2.csv.
