# Tool commands of the flow. Targets that name a tool live here.
