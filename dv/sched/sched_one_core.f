+define+TB_ONE_CORE
-f dv/sched/sched.f
