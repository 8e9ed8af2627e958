formal/mtn_linv_owner_check.sv
formal/mtn_linv_user_check.sv
formal/mtn_linv_bind.sv
