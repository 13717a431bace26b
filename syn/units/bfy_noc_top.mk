# Full NoC, synthesis and timing only
