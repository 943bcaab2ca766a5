+define+SQ_SMALL
-f dv/unit/bpu/bpu.f
