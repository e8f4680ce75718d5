-f rtl/mms_rx.f
-f dv/checkers/checkers.f
-f dv/tb/model/model.f
-f dv/tb/tb.f
