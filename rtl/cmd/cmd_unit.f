// The command unit alone, with its job and grace sequencers
-f rtl/lib.f
-f rtl/cmd/cmd.f
