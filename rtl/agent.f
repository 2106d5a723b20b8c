// Cluster agent, leaf modules first
rtl/agent/zl2_agent_remap.v
rtl/agent/zl2_agent_lookup.v
rtl/agent/zl2_agent_table.v
rtl/agent/zl2_agent_rdata.v
rtl/agent/zl2_agent_snoop.v
rtl/agent/zl2_agent.v
