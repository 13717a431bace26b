# Full design, synthesis and timing only
